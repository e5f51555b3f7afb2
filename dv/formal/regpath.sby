[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
bmc: abc bmc3
cover: btor --syn btormc

[script]
read_slang --top aby_regpath_formal -f files.f
prep -top aby_regpath_formal

[files]
files.f
