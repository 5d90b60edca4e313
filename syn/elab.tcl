# Elaboration check: no latch, loop, undriven or multiply driven net
yosys -import
set build $::env(BUILD)
read_slang -D SYNTHESIS -f rtl/shn_${build}.f --top shn_top
hierarchy -check -top shn_top
yosys proc
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
