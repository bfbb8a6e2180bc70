rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_work_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/work/work.f
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_axi_pkg.sv
dv/tb/lug_tb_axi_mem.sv
dv/tb/lug_tb_watchdog.sv
dv/tb/lug_tb_cfg_pkg.sv
dv/tb/lug_tb_cfg_driver.sv
dv/tb/lug_tb_reset_quiet.sv
dv/unit/work/tb_lug_work.sv
