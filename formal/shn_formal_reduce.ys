# Keep only the cone of the checks
select -set coi t:$check t:$assert t:$assume t:$cover %u %u %u %ci*
delete t:* @coi %d
opt_clean -purge
opt -fast -purge

# Give undefined shift results a free value, which the AIGER engines need
techmap
setundef -anyseq
opt -fast -purge
stat
