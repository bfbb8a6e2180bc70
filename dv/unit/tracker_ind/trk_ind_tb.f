+define+LUG_BUILD_LARGE
+incdir+rtl/common
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_tracker_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/tracker/tracker.f
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_watchdog.sv
dv/unit/tracker_ind/trk_ind_tb.sv
