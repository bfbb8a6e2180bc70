rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_watchdog.sv
dv/tb/lug_tb_cfg_pkg.sv
dv/tb/lug_tb_cfg_driver.sv
dv/tb/lug_tb_reset_quiet.sv
dv/unit/tbinfra/tb_cfg_driver.sv
