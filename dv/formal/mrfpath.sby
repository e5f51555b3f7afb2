[tasks]
prove
bmc
ind

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12
ind: mode prove
ind: depth 1
prove: aigsmt none
bmc: aigsmt none

[engines]
prove: abc pdr
bmc: abc bmc3
ind: smtbmc yices

[script]
read_slang --top aby_mrfpath_formal -f files.f
prep -top aby_mrfpath_formal
flatten
memory_map -formal
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
files.f
