[tasks]
pool
issue
progress

[options]
mode prove
pool: depth 12
issue: depth 4
progress: depth 3

[engines]
pool: smtbmc yices
issue: smtbmc yices
progress: smtbmc yices

[script]
pool: read_slang -D ABY_FORMAL_POOL --top aby_sched_formal -f files.f
issue: read_slang -D ABY_FORMAL_ISSUE --top aby_sched_formal -f files.f
progress: read_slang -D ABY_FORMAL_PROGRESS --top aby_sched_formal -f files.f
prep -top aby_sched_formal

[files]
files.f
