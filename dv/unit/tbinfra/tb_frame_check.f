-f dv/tb/lug_tb.f
dv/unit/tbinfra/tb_frame_check.sv
