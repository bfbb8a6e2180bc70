-f rtl/common/common.f
+incdir+dv/formal
dv/formal/lug_fifo_props.sv
dv/formal/lug_fifo_ram_props.sv
dv/formal/lug_fifo_formal.sv
