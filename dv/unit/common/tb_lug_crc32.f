-f rtl/common/common.f
dv/unit/common/tb_crc32_harness.sv
dv/unit/common/tb_lug_crc32.sv
