dv/tb/ref/lug_ref_pkg.sv
dv/tb/ref/lug_ref_model_pkg.sv
dv/tb/ref/lug_ref_sw_pkg.sv
dv/tb/ref/lug_ref_sb_pkg.sv
dv/tb/ref/lug_ref_tap.sv
dv/tb/ref/lug_ref_drain.sv
