[tasks]
kind
bmc
cover

[options]
kind: mode prove
kind: depth 4
kind: timeout 600
bmc: mode bmc
bmc: depth 18
bmc: timeout 1800
cover: mode cover
cover: depth 18
cover: timeout 1200

[engines]
kind: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -f rtl/shn_formal.f formal/shn_comp_agree.sv --top shn_comp_agree
script formal/shn_comp_reduce.ys

[files]
rtl
formal
