[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
bmc: timeout 900
bmc: aigsmt none
cover: mode cover
cover: depth 10
cover: timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_rtlil seed.il

[files]
seed.il
