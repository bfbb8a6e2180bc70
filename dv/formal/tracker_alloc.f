+define+LUG_BUILD_SMALL
+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_tracker_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/tracker/lug_tracker_pool.sv
rtl/tracker/lug_tracker_ift.sv
dv/formal/lug_alloc_props.sv
dv/formal/lug_tracker_alloc_bind.sv
dv/formal/lug_tracker_alloc_formal.sv
