# Check that one property and the reset assumptions remain
chformal -lower
select -assert-count 1 t:$assert
select -assert-count 2 t:$assume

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
