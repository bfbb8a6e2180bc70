+define+LUG_BUILD_SMALL
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_feedback_pkg.sv
-f rtl/feedback/feedback.f
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_watchdog.sv
dv/tb/lug_tb_cfg_pkg.sv
dv/tb/lug_tb_cfg_driver.sv
dv/tb/lug_tb_reset_quiet.sv
dv/unit/feedback/lug_feedback_tb.sv
