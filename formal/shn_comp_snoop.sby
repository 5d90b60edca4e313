[tasks]
bmc
kind
pdr
cover

[options]
bmc: mode bmc
bmc: depth 20
bmc: timeout 600
kind: mode prove
kind: depth 3
kind: timeout 900
pdr: mode prove
pdr: timeout 600
cover: mode cover
cover: depth 20
cover: timeout 600

[engines]
bmc: smtbmc yices
kind: smtbmc bitwuzla
pdr: abc pdr
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -f rtl/shn_formal.f formal/shn_comp_queue.sv formal/shn_comp_snoop.sv --top shn_comp_snoop
script formal/shn_comp_snoop.ys

[files]
rtl
formal
