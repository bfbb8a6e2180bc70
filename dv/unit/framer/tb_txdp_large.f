+incdir+rtl/common
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_fetch_pkg.sv
rtl/pkg/lug_framer_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/fetch/fetch.f
-f rtl/framer/framer.f
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_frame_pkg.sv
dv/tb/lug_tb_axi_pkg.sv
dv/tb/lug_tb_axi_mem.sv
dv/tb/lug_tb_watchdog.sv
dv/unit/framer/tb_txdp_pkg.sv
dv/unit/framer/tb_txdp.sv
