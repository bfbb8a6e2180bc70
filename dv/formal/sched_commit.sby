[tasks]
small
large

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -D LUG_BUILD_SMALL -f dv/formal/sched_commit.f --top lug_sched_commit_formal
large: read_slang -D FORMAL -D LUG_BUILD_LARGE -f dv/formal/sched_commit.f --top lug_sched_commit_formal
prep -top lug_sched_commit_formal
# memories become flops and undefined bits free inputs, which the trace
# converter and the AIGER writer need
flatten
memory_map
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
dv/formal dv/formal
