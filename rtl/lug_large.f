+define+LUG_BUILD_LARGE
+incdir+rtl/common
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
