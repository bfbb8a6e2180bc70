bind lug_sched_tags lug_sched_tags_props u_tags_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_i(alloc_valid_i),
    .alloc_pos_i  (alloc_pos_i),
    .alloc_lines_i(alloc_lines_i),
    .tag_valid_i  (tag_valid_i),
    .tag_i        (tag_i),
    .look_valid_i (look_valid_i),
    .look_load_i  (look_load_i),
    .look_line_i  (look_line_i),
    .look_qp_i    (look_qp_i),
    .look_psn_i   (look_psn_i),
    .look_match_o (look_match_o),
    .look_lap_o   (look_lap_o)
);
