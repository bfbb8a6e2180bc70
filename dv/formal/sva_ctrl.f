-f dv/unit/ctrl/ctrl_small.f
+incdir+dv/formal
dv/formal/lug_fifo_props.sv
dv/formal/lug_fifo_bind.sv
dv/formal/lug_fifo_ram_props.sv
dv/formal/lug_rr_arb_props.sv
dv/formal/lug_ctrl_qp_props.sv
