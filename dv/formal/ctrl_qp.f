+define+LUG_BUILD_SMALL
+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_ctrl_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/ctrl/lug_ctrl_qp.sv
dv/formal/lug_ctrl_qp_props.sv
dv/formal/lug_ctrl_qp_formal.sv
