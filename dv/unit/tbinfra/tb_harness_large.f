-f dv/tb/tb_top_large.f
dv/unit/tbinfra/tb_harness.sv
