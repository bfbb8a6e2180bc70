-f rtl/common/common.f
dv/unit/common/tb_arb_harness.sv
dv/unit/common/tb_lug_arb.sv
