+incdir+rtl/common
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_rx_pkg.sv
rtl/pkg/lug_deliver_pkg.sv
-f rtl/rx/rx.f
-f rtl/deliver/deliver.f
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_frame_pkg.sv
dv/tb/lug_tb_axi_pkg.sv
dv/tb/lug_tb_axi_mem.sv
dv/tb/lug_tb_watchdog.sv
dv/tb/lug_tb_cfg_pkg.sv
dv/tb/lug_tb_cfg_driver.sv
dv/unit/rx/tb_lug_rxdl_pkg.sv
dv/unit/rx/tb_lug_rxdl.sv
