+incdir+rtl/common
+incdir+dv/formal
rtl/common/lug_lowest_set.sv
rtl/common/lug_rr_arb.sv
dv/formal/lug_rr_arb_props.sv
dv/formal/lug_rr_arb_formal.sv
