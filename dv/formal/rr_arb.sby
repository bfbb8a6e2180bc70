[tasks]
n2
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n2: read_slang -D FORMAL -f dv/formal/rr_arb.f --top lug_rr_arb_formal -G N=2
n4: read_slang -D FORMAL -f dv/formal/rr_arb.f --top lug_rr_arb_formal -G N=4
n5: read_slang -D FORMAL -f dv/formal/rr_arb.f --top lug_rr_arb_formal -G N=5
prep -top lug_rr_arb_formal
# memories become flops and undefined bits free inputs, which the trace
# converter and the AIGER writer need
flatten
memory_map
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
dv/formal dv/formal
