[tasks]
kind
cover
again
bmc

[options]
kind: mode prove
kind: depth 2
kind: timeout 600
cover: mode cover
cover: depth 16
cover: timeout 600
again: mode cover
again: depth 40
again: timeout 1800
bmc: mode bmc
bmc: depth 18
bmc: timeout 3600

[engines]
kind: smtbmc yices
cover: smtbmc yices
again: smtbmc yices
bmc: smtbmc yices

[script]
~again: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -f rtl/shn_formal.f formal/shn_comp_line.sv --top shn_comp_line
again: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -D SHN_LINE_AGAIN -f rtl/shn_formal.f formal/shn_comp_line.sv --top shn_comp_line
script formal/shn_comp_reduce.ys

[files]
rtl
formal
