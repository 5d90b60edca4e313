# Flatten the harness to single-bit cells
prep -top shn_formal_top
flatten
bmuxmap
demuxmap
splitcells
splitnets -driver
simplemap
opt_clean -purge
