[tasks]
bmc
deep

[options]
bmc: mode bmc
bmc: depth 18
bmc: timeout 1200
deep: mode bmc
deep: depth 22
deep: timeout 3600

[engines]
bmc: abc bmc3
deep: abc bmc3

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -D SHN_FP_FILTER -f rtl/shn_formal.f formal/shn_formal_agents.sv formal/shn_formal_mem.sv formal/shn_formal_top.sv --top shn_formal_top
script formal/shn_formal_flat.ys
script formal/shn_formal_reduce.ys

[files]
rtl
formal
