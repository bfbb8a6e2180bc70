[tasks]
banks4
banks1

[options]
mode prove

[engines]
abc pdr

[script]
banks4: read_slang -D FORMAL -f dv/formal/work_rmw.f --top lug_work_rmw_formal -G Depth=16 -G Banks=4 -G Slots=2
banks1: read_slang -D FORMAL -f dv/formal/work_rmw.f --top lug_work_rmw_formal -G Depth=4 -G Width=2 -G Banks=1 -G Slots=4
prep -top lug_work_rmw_formal
# memories become flops and undefined bits free inputs, which the trace
# converter and the AIGER writer need
flatten
memory_map
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
dv/formal dv/formal
