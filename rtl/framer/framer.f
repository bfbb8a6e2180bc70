rtl/framer/lug_framer_lookup.sv
rtl/framer/lug_framer_hdr.sv
rtl/framer/lug_framer_read.sv
rtl/framer/lug_framer_beat.sv
rtl/framer/lug_framer_ctrl.sv
rtl/framer/lug_framer_egress.sv
rtl/framer/lug_framer_backlog.sv
rtl/framer/lug_framer.sv
