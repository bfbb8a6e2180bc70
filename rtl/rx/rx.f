rtl/rx/lug_rx_buf.sv
rtl/rx/lug_rx_parse.sv
rtl/rx/lug_rx_merge.sv
rtl/rx/lug_rx.sv
