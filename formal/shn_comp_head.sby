[tasks]
kind
pdr
cover

[options]
kind: mode prove
kind: depth 6
kind: timeout 1800
pdr: mode prove
pdr: timeout 600
cover: mode cover
cover: depth 16
cover: timeout 600

[engines]
kind: smtbmc yices
pdr: abc pdr
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -f rtl/shn_formal.f dv/unit/tracker_table/shn_tracker_table_head_check.sv formal/shn_comp_head.sv --top shn_comp_head
script formal/shn_comp_complete.ys

[files]
rtl
formal
dv
