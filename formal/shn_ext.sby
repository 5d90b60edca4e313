[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
bmc: timeout 1200
cover: mode cover
cover: depth 14
cover: timeout 1200

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL -D SHN_FORMAL_EXT -D SHN_FP_TRACKER -D SHN_FP_CREDIT -D SHN_FP_GRANT -D SHN_FP_SNOOP -D SHN_FP_FILTER -D SHN_FP_COMPLETE -D SHN_FP_CONFORM -D SHN_FP_APB -f rtl/shn_formal.f formal/shn_formal_agents.sv formal/shn_formal_mem.sv formal/shn_formal_apb.sv formal/shn_formal_top.sv --top shn_formal_top
script formal/shn_formal_flat.ys
bmc: delete t:$cover
cover: chformal -lower
cover: delete t:$assert t:$cover %u */c_ext_* %d
script formal/shn_formal_ext_reduce.ys

[files]
rtl
formal
