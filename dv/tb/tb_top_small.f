-f rtl/lug_small.f
-f dv/tb/lug_tb.f
dv/tb/tb_top.sv
