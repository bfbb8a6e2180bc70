+define+LUG_BUILD_SMALL
+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_rx_pkg.sv
rtl/pkg/lug_deliver_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/deliver/lug_deliver_pool.sv
dv/formal/lug_deliver_pool_props.sv
dv/formal/lug_deliver_pool_bind.sv
dv/formal/lug_deliver_pool_formal.sv
