+incdir+rtl/common
+incdir+dv/formal
rtl/common/lug_fifo.sv
dv/formal/lug_fifo_props.sv
dv/formal/lug_fifo_bind.sv
dv/formal/lug_fifo_formal.sv
