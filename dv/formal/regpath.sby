[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D ABY_REGPATH_INVARIANTS --top aby_regpath_formal -f files.f
bmc: read_slang --top aby_regpath_formal -f files.f
cover: read_slang --top aby_regpath_formal -f files.f
prep -top aby_regpath_formal
flatten
memory_map
opt -full
techmap
opt -fast

[files]
files.f
