[tasks]
prove
bmc
reach_full reach
reach_walk reach
reach_deep reach

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 7
reach: mode bmc
reach: depth 30
reach: expect fail
aigsmt none

[engines]
prove: abc pdr
bmc: abc bmc3
reach: abc bmc3

[script]
prove: read_slang --top aby_regpath_formal -f files.f
bmc: read_slang --top aby_regpath_formal -f files.f
reach_full: read_slang -D REACH=0 --top aby_regpath_formal -f files.f
reach_walk: read_slang -D REACH=1 --top aby_regpath_formal -f files.f
reach_deep: read_slang -D REACH=5 -D REACH_GUIDE --top aby_regpath_formal -f files.f
prep -top aby_regpath_formal
flatten
memory_map -formal
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
files.f
