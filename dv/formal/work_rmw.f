+incdir+rtl/common
+incdir+dv/formal
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/work/lug_work_rmw.sv
dv/formal/lug_work_rmw_props.sv
dv/formal/lug_work_rmw_bind.sv
dv/formal/lug_work_rmw_formal.sv
