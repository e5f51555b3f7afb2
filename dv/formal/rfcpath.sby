[tasks]
facts
prove
bmc check
bmc_guided check
fault check
reach_walk reach
reach_hit reach
reach_deep reach
reach_partial reach
reach_evict reach
reach_merge reach
reach_load reach
reach_held reach
reach_dead reach
reach_bypass reach

[options]
facts: mode prove
facts: depth 1
prove: mode prove
prove: depth 1
check: mode bmc
bmc: depth 6
bmc_guided: depth 20
fault: depth 20
reach: mode bmc
reach: depth 30
reach: expect fail
check: aigsmt none
reach: aigsmt none

[engines]
facts: smtbmc bitwuzla
prove: smtbmc yices
check: abc bmc3
reach: abc bmc3

[script]
facts: read_slang -D ABY_RFC_FACTS --top aby_rfcpath_formal -f files.f
prove: read_slang --top aby_rfcpath_formal -f files.f
bmc: read_slang -D ABY_RFC_BOUNDED --top aby_rfcpath_formal -f files.f
bmc_guided: read_slang -D ABY_RFC_BOUNDED -D GUIDE --top aby_rfcpath_formal -f files.f
fault: read_slang -D ABY_RFC_ALL -D GUIDE --top aby_rfcpath_formal -f files.f
reach_walk: read_slang -D REACH=0 --top aby_rfcpath_formal -f files.f
reach_hit: read_slang -D REACH=1 -D GUIDE --top aby_rfcpath_formal -f files.f
reach_deep: read_slang -D REACH=2 -D GUIDE --top aby_rfcpath_formal -f files.f
reach_partial: read_slang -D REACH=3 -D GUIDE --top aby_rfcpath_formal -f files.f
reach_evict: read_slang -D REACH=4 -D GUIDE --top aby_rfcpath_formal -f files.f
reach_merge: read_slang -D REACH=5 -D GUIDE --top aby_rfcpath_formal -f files.f
reach_load: read_slang -D REACH=6 -D GUIDE --top aby_rfcpath_formal -f files.f
reach_held: read_slang -D REACH=7 -D GUIDE --top aby_rfcpath_formal -f files.f
reach_dead: read_slang -D REACH=8 --top aby_rfcpath_formal -f files.f
reach_bypass: read_slang -D REACH=9 --top aby_rfcpath_formal -f files.f
prep -top aby_rfcpath_formal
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
