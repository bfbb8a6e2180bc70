[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -f dv/formal/sched_tags.f --top lug_sched_tags_formal
prep -top lug_sched_tags_formal
# memories become flops and undefined bits free inputs, which the trace
# converter and the AIGER writer need
flatten
memory_map
techmap t:$shiftx
setundef -anyseq

[files]
# the proof build with an eight-line payload ring and narrow owner tags comes from dv/formal/run.py, which sets LUG_FORMAL_OUT
rtl rtl
dv/formal dv/formal
rtl/pkg/lug_cfg_pkg.sv ${LUG_FORMAL_OUT}/pkg_ring/lug_cfg_pkg.sv
