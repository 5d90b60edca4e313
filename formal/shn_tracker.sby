[tasks]
bmc
prove
kind

[options]
bmc: mode bmc
bmc: depth 20
bmc: timeout 2400
prove: mode prove
prove: timeout 600
kind: mode prove
kind: depth 8
kind: timeout 900

[engines]
bmc: smtbmc yices
prove: abc pdr
kind: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -D SHN_FP_TRACKER -f rtl/shn_formal.f formal/shn_formal_agents.sv formal/shn_formal_mem.sv formal/shn_formal_top.sv --top shn_formal_top
script formal/shn_formal_reduce.ys

[files]
rtl
formal
