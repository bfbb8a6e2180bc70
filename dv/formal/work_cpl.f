+define+LUG_BUILD_SMALL
+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_work_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/work/lug_work_rmw.sv
rtl/work/lug_work_cpl.sv
dv/formal/lug_work_cpl_props.sv
dv/formal/lug_work_cpl_bind.sv
dv/formal/lug_work_cpl_formal.sv
