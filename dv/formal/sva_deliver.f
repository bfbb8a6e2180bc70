-f dv/unit/rx/tb_lug_rxdl_small.f
+incdir+dv/formal
dv/formal/lug_deliver_pool_props.sv
dv/formal/lug_deliver_pool_bind.sv
