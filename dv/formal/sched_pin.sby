[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f dv/formal/sched_pin.f --top lug_sched_commit_formal
prep -top lug_sched_commit_formal
# memories become flops and undefined bits free inputs, which the trace
# converter and the AIGER writer need
flatten
memory_map
techmap t:$shiftx
setundef -anyseq

[files]
# the small build with an eight-line payload ring comes from dv/formal/run.py, which sets LUG_FORMAL_OUT
rtl rtl
dv/formal dv/formal
rtl/pkg/lug_cfg_pkg.sv ${LUG_FORMAL_OUT}/pkg_lines/lug_cfg_pkg.sv
