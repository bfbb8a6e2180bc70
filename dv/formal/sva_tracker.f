-f dv/unit/tracker/tb_lug_tracker_small.f
+incdir+dv/formal
dv/formal/lug_fifo_props.sv
dv/formal/lug_fifo_bind.sv
dv/formal/lug_fifo_ram_props.sv
dv/formal/lug_rr_arb_props.sv
dv/formal/lug_alloc_props.sv
dv/formal/lug_tracker_alloc_bind.sv
