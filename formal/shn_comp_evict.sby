[tasks]
kind
cover

[options]
kind: mode prove
kind: depth 4
kind: timeout 300
cover: mode cover
cover: depth 16
cover: timeout 300

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -f rtl/shn_formal.f formal/shn_comp_evict.sv --top shn_comp_evict
script formal/shn_comp_reduce.ys

[files]
rtl
formal
