-f rtl/common/common.f
-f rtl/macros/macros.f
dv/unit/common/tb_stream_harness.sv
dv/unit/common/tb_lug_fifo.sv
