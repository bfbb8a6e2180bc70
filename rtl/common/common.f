+incdir+rtl/common
rtl/common/lug_lowest_set.sv
rtl/common/lug_rr_arb.sv
rtl/common/lug_rst_sync.sv
rtl/common/lug_sync.sv
rtl/common/lug_skid.sv
rtl/common/lug_fifo.sv
rtl/common/lug_ram_sp_tile.sv
rtl/common/lug_ram_sp.sv
rtl/common/lug_ram_1r1w_tile.sv
rtl/common/lug_ram_1r1w.sv
rtl/common/lug_fifo_ram.sv
rtl/common/lug_crc32.sv
