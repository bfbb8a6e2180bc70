-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_tracker_pkg.sv
-f rtl/tracker/tracker.f
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_watchdog.sv
dv/unit/tracker/tb_lug_tracker.sv
