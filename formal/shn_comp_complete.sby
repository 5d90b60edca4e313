[tasks]
kind
bmc
cover

[options]
kind: mode prove
kind: depth 5
kind: timeout 2700
bmc: mode bmc
bmc: depth 30
bmc: timeout 600
cover: mode cover
cover: depth 30
cover: timeout 600

[engines]
kind: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -f rtl/shn_formal.f formal/shn_comp_complete.sv --top shn_comp_complete
script formal/shn_comp_complete.ys

[files]
rtl
formal
