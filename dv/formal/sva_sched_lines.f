-f dv/unit/sched/sched_tb_small.f
+incdir+dv/formal
dv/formal/lug_sched_tags_props.sv
dv/formal/lug_sched_tags_bind.sv
dv/formal/lug_sched_pin_props.sv
