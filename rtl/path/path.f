rtl/path/lug_path_issue.sv
rtl/path/lug_path_front.sv
rtl/path/lug_path_cand.sv
rtl/path/lug_path_mid.sv
rtl/path/lug_path_exec.sv
rtl/path/lug_path_cfg.sv
rtl/path/lug_path_lists.sv
rtl/path/lug_path_decide.sv
rtl/path/lug_path_peer.sv
rtl/path/lug_path_emit.sv
rtl/path/lug_path_out.sv
rtl/path/lug_path_tail.sv
rtl/path/lug_path.sv
