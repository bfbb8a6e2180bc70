+incdir+rtl/common
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_ctrl_pkg.sv
-f rtl/macros/macros.f
-f rtl/common/common.f
-f rtl/ctrl/ctrl.f
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_watchdog.sv
dv/tb/lug_tb_reset_quiet.sv
dv/unit/ctrl/lug_ctrl_tb.sv
