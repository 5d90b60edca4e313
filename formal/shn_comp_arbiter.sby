[tasks]
kind
cover

[options]
kind: mode prove
kind: depth 26
kind: timeout 300
cover: mode cover
cover: depth 23
cover: timeout 300

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -f rtl/shn_formal.f formal/shn_comp_arbiter.sv --top shn_comp_arbiter
script formal/shn_comp_complete.ys

[files]
rtl
formal
