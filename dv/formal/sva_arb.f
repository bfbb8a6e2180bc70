-f dv/unit/common/tb_lug_arb.f
+incdir+dv/formal
dv/formal/lug_rr_arb_props.sv
