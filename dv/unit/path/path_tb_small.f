+define+LUG_BUILD_SMALL
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_path_pkg.sv
-f rtl/path/path.f
dv/tb/lug_tb_pkg.sv
dv/tb/lug_tb_watchdog.sv
dv/unit/path/lug_path_model.sv
dv/unit/path/lug_path_tb.sv
