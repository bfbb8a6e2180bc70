-f rtl/lug_large.f
-f dv/tb/lug_tb.f
dv/tb/tb_top.sv
