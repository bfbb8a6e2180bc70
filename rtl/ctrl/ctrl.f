rtl/ctrl/lug_ctrl_axil.sv
rtl/ctrl/lug_ctrl_regs.sv
rtl/ctrl/lug_ctrl_tbl.sv
rtl/ctrl/lug_ctrl_qp.sv
rtl/ctrl/lug_ctrl_evtq.sv
rtl/ctrl/lug_ctrl.sv
