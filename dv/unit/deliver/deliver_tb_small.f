+define+LUG_BUILD_SMALL
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_ctrl_pkg.sv
rtl/pkg/lug_rx_pkg.sv
rtl/pkg/lug_deliver_pkg.sv
rtl/pkg/lug_feedback_pkg.sv
-f rtl/deliver/deliver.f
-f rtl/feedback/feedback.f
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_watchdog.sv
dv/tb/lug_tb_cfg_pkg.sv
dv/tb/lug_tb_cfg_driver.sv
dv/unit/deliver/lug_deliver_tb.sv
