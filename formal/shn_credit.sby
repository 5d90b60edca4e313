[tasks]
kind

[options]
kind: mode prove
kind: depth 3
kind: timeout 900

[engines]
kind: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -D SHN_FP_CREDIT -f rtl/shn_formal.f formal/shn_formal_agents.sv formal/shn_formal_mem.sv formal/shn_formal_top.sv --top shn_formal_top
script formal/shn_formal_flat.ys
script formal/shn_formal_reduce.ys

[files]
rtl
formal
