-f dv/unit/common/tb_lug_fifo.f
+incdir+dv/formal
dv/formal/lug_fifo_props.sv
dv/formal/lug_fifo_bind.sv
dv/formal/lug_fifo_ram_props.sv
