+define+LUG_BUILD_SMALL
+incdir+rtl/common
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_path_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/path/path.f
dv/unit/path_ind/lug_path_ind_tb.sv
