-f dv/unit/sched/sched_tb_small.f
+incdir+dv/formal
dv/formal/lug_fifo_props.sv
dv/formal/lug_fifo_bind.sv
dv/formal/lug_fifo_ram_props.sv
dv/formal/lug_rr_arb_props.sv
dv/formal/lug_sched_commit_props.sv
