[tasks]
facts
prove
bmc
cover

[options]
facts: mode prove
facts: depth 1
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 10
bmc: aigsmt none

[engines]
facts: smtbmc yices
facts: smtbmc bitwuzla
prove: smtbmc yices
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
facts: read_slang -D ABY_FORMAL_MRF_FACTS --top aby_mrfpath_formal -f files.f
prove: read_slang --top aby_mrfpath_formal -f files.f
bmc: read_slang -D ABY_FORMAL_MRF_BOUNDED --top aby_mrfpath_formal -f files.f
cover: read_slang -D ABY_FORMAL_MRF_COVER --top aby_mrfpath_formal -f files.f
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
