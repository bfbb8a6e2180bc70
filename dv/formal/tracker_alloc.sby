[tasks]
entries
blocks

[options]
mode prove

[engines]
abc pdr

[script]
entries: read_slang -D FORMAL -f dv/formal/tracker_alloc.f --top lug_tracker_alloc_formal -G Blocks=0
blocks: read_slang -D FORMAL -f dv/formal/tracker_alloc.f --top lug_tracker_alloc_formal -G Blocks=1
prep -top lug_tracker_alloc_formal
# memories become flops and undefined bits free inputs, which the trace
# converter and the AIGER writer need
flatten
memory_map
techmap t:$shiftx
setundef -anyseq

[files]
# the proof build's package comes from dv/formal/run.py, which sets LUG_FORMAL_OUT
rtl rtl
dv/formal dv/formal
rtl/pkg/lug_cfg_pkg.sv ${LUG_FORMAL_OUT}/pkg/lug_cfg_pkg.sv
