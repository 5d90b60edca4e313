# Keep the cone of every check of the extended harness
chformal -lower
select -assert-count 2 t:$assume
select -set coi t:$assert t:$assume t:$cover %u %u %ci*
delete t:* @coi %d
opt_clean -purge
opt -fast -purge

# Give undefined shift results a free value, which the AIGER engines need
techmap
setundef -anyseq
opt -fast -purge
stat
