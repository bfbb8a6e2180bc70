[tasks]
proof_size
small_bmc

[options]
proof_size: mode prove
small_bmc: mode bmc
small_bmc: depth 15

[engines]
proof_size: abc pdr
small_bmc: abc bmc3

[script]
read_slang -D FORMAL -f dv/formal/ctrl_qp.f --top lug_ctrl_qp_formal
prep -top lug_ctrl_qp_formal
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
proof_size: rtl/pkg/lug_cfg_pkg.sv ${LUG_FORMAL_OUT}/pkg/lug_cfg_pkg.sv
