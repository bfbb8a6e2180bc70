rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_cc_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/cc/cc.f
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_watchdog.sv
dv/tb/lug_tb_cfg_pkg.sv
dv/tb/lug_tb_cfg_driver.sv
dv/unit/cc/lug_cc_tb.sv
