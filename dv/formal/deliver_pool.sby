[tasks]
blocks2
blocks4

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -f dv/formal/deliver_pool.f --top lug_deliver_pool_formal
prep -top lug_deliver_pool_formal
# memories become flops and undefined bits free inputs, which the trace
# converter and the AIGER writer need
flatten
memory_map
techmap t:$shiftx
setundef -anyseq

[files]
# the proof build with two blocks and a four-block window, or with four
# blocks and a two-block window, comes from dv/formal/run.py, which sets
# LUG_FORMAL_OUT
rtl rtl
dv/formal dv/formal
blocks2: rtl/pkg/lug_cfg_pkg.sv ${LUG_FORMAL_OUT}/pkg_window/lug_cfg_pkg.sv
blocks4: rtl/pkg/lug_cfg_pkg.sv ${LUG_FORMAL_OUT}/pkg_pairs/lug_cfg_pkg.sv
