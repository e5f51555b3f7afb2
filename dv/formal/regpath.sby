[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 10

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top aby_regpath_formal -f files.f
prep -top aby_regpath_formal
bmc: flatten
bmc: memory_map
bmc: opt -full
bmc: techmap
bmc: opt -fast
bmc: setundef -undriven -anyseq
bmc: setundef -anyseq

[files]
files.f
