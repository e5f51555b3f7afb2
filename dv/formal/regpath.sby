[tasks]
prove
bmc check
bmc_guided check
reach_full reach
reach_read reach
reach_walk reach
reach_deep reach

[options]
prove: mode prove
check: mode bmc
bmc: depth 7
bmc_guided: depth 30
reach: mode bmc
reach: depth 30
reach: expect fail
aigsmt none

[engines]
prove: abc pdr
check: abc bmc3
reach: abc bmc3

[script]
prove: read_slang --top aby_regpath_formal -f files.f
bmc: read_slang --top aby_regpath_formal -f files.f
bmc_guided: read_slang -D GUIDE --top aby_regpath_formal -f files.f
reach_full: read_slang -D REACH=0 --top aby_regpath_formal -f files.f
reach_read: read_slang -D REACH=2 -D GUIDE --top aby_regpath_formal -f files.f
reach_walk: read_slang -D REACH=1 --top aby_regpath_formal -f files.f
reach_deep: read_slang -D REACH=5 -D GUIDE --top aby_regpath_formal -f files.f
prep -top aby_regpath_formal
flatten
tcl ungate_clocks.tcl
memory_map -formal
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
files.f
ungate_clocks.tcl
