-f dv/unit/work/tb_lug_work_small.f
+incdir+dv/formal
dv/formal/lug_work_rmw_props.sv
dv/formal/lug_work_rmw_bind.sv
dv/formal/lug_work_cpl_props.sv
dv/formal/lug_work_cpl_bind.sv
