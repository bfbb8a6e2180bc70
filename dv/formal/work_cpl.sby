[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -D FORMAL -f dv/formal/work_cpl.f --top lug_work_cpl_formal
prep -top lug_work_cpl_formal
# memories become flops and undefined bits free inputs, which the trace
# converter and the AIGER writer need
flatten
memory_map
techmap t:$shiftx
setundef -anyseq

[files]
# the proof build with four QPs, eight messages and 6-bit PSNs comes from dv/formal/run.py, which sets LUG_FORMAL_OUT
rtl rtl
dv/formal dv/formal
rtl/pkg/lug_cfg_pkg.sv ${LUG_FORMAL_OUT}/pkg_chain/lug_cfg_pkg.sv
