[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
bmc: timeout 900
bmc: aigsmt none
cover: mode cover
cover: depth 12
cover: timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -D SHN_FP_SNOOP -f rtl/shn_formal.f formal/shn_formal_agents.sv formal/shn_formal_mem.sv formal/shn_formal_top.sv --top shn_formal_top
script formal/shn_formal_flat.ys
script formal/shn_formal_reduce.ys

[files]
rtl
formal
