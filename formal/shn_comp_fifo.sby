[tasks]
kind

[options]
kind: mode prove
kind: depth 2
kind: timeout 1200

[engines]
kind: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -f rtl/shn_formal.f formal/shn_comp_queue.sv formal/shn_comp_fifo_check.sv formal/shn_comp_fifo.sv --top shn_comp_fifo
script formal/shn_comp_reduce.ys

[files]
rtl
formal
