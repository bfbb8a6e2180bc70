[tasks]
depth1
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -D FORMAL -f dv/formal/fifo.f --top lug_fifo_formal -G Depth=1
depth3: read_slang -D FORMAL -f dv/formal/fifo.f --top lug_fifo_formal -G Depth=3
depth4: read_slang -D FORMAL -f dv/formal/fifo.f --top lug_fifo_formal -G Depth=4
prep -top lug_fifo_formal
# memories become flops and undefined bits free inputs, which the trace
# converter and the AIGER writer need
flatten
memory_map
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
dv/formal dv/formal
