rtl/cc/lug_cc_recip.sv
rtl/cc/lug_cc_wheel.sv
rtl/cc/lug_cc_cfg.sv
rtl/cc/lug_cc_law.sv
rtl/cc/lug_cc_admit.sv
rtl/cc/lug_cc_emit.sv
rtl/cc/lug_cc.sv
