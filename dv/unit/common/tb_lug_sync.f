-f rtl/common/common.f
dv/unit/common/tb_lug_sync.sv
