[tasks]
bmc
deep
pdr

[options]
bmc: mode bmc
bmc: depth 16
bmc: timeout 1200
deep: mode bmc
deep: depth 20
deep: timeout 3600
pdr: mode prove
pdr: timeout 3000

[engines]
bmc: abc bmc3
deep: abc bmc3
pdr: abc pdr

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -D SHN_FP_GRANT -f rtl/shn_formal.f formal/shn_formal_agents.sv formal/shn_formal_mem.sv formal/shn_formal_top.sv --top shn_formal_top
script formal/shn_formal_flat.ys
script formal/shn_formal_reduce.ys

[files]
rtl
formal
