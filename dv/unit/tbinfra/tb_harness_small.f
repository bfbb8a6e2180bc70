-f dv/tb/tb_top_small.f
dv/unit/tbinfra/tb_harness.sv
