-f dv/tb/lug_tb.f
dv/unit/tbinfra/axi_test_pkg.sv
dv/unit/tbinfra/axi_test_master.sv
dv/unit/tbinfra/axi_mem_pair.sv
dv/unit/tbinfra/tb_axi_mem.sv
