rtl/pkg/lug_cfg_pkg.sv
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_frame_pkg.sv
dv/tb/lug_tb_watchdog.sv
-f dv/tb/ref/lug_ref.f
dv/unit/verif/tb_lug_ref.sv
