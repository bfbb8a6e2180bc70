-f dv/tb/tb_top_small.f
-f dv/tb/ref/lug_ref.f
+incdir+dv/tb/tests
dv/tb/tests/top_tb.sv
dv/tb/lug_tb_cover_frame.sv
dv/tb/lug_tb_cover.sv
dv/tb/lug_tb_cover_bind.sv
dv/tb/lug_tb_known.sv
dv/tb/lug_tb_perf.sv
