[tasks]
order
lemmas
entry
view
prove
bmc
cover

[options]
order: mode prove
order: depth 1
lemmas: mode prove
lemmas: depth 1
entry: mode prove
entry: depth 1
view: mode prove
view: depth 1
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
order: smtbmc yices
lemmas: smtbmc yices
entry: smtbmc yices
view: smtbmc yices
prove: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D ABY_REGPATH_INVARIANTS -D ABY_REGPATH_ORDER --top aby_regpath_formal -f files.f
lemmas: read_slang -D ABY_REGPATH_INVARIANTS -D ABY_REGPATH_LEMMAS --top aby_regpath_formal -f files.f
entry: read_slang -D ABY_REGPATH_INVARIANTS -D ABY_REGPATH_ENTRY --top aby_regpath_formal -f files.f
view: read_slang -D ABY_REGPATH_INVARIANTS -D ABY_REGPATH_VIEW --top aby_regpath_formal -f files.f
prove: read_slang -D ABY_REGPATH_INVARIANTS -D ABY_REGPATH_VALUES --top aby_regpath_formal -f files.f
bmc: read_slang --top aby_regpath_formal -f files.f
cover: read_slang --top aby_regpath_formal -f files.f
prep -top aby_regpath_formal

[files]
files.f
