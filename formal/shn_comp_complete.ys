# Flatten the harness to single-bit cells
prep -auto-top
flatten
bmuxmap
demuxmap
splitcells
splitnets -driver
simplemap
opt_clean -purge

# Check that the property and the assumptions remain
chformal -lower
select -assert-min 1 t:$assert
select -assert-min 2 t:$assume

# Keep only the cone of the checks
select -set coi t:$assert t:$assume t:$cover %u %u %ci*
delete t:* @coi %d
opt_clean -purge
opt -fast -purge

# Give undefined shift results a free value, which the AIGER engines need
techmap
setundef -anyseq
opt -fast -purge
stat
