dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_frame_pkg.sv
dv/tb/lug_tb_mac_pkg.sv
dv/tb/lug_tb_fabric_pkg.sv
dv/tb/lug_tb_axi_pkg.sv
dv/tb/lug_tb_mac_tx.sv
dv/tb/lug_tb_mac_rx.sv
dv/tb/lug_tb_fabric.sv
dv/tb/lug_tb_axi_mem.sv
dv/tb/lug_tb_axil_master.sv
dv/tb/lug_tb_watchdog.sv
