bind lug_tracker_ift lug_alloc_props #(
    .Entries(lug_cfg_pkg::IftEntries),
    .Frees  (2)
) u_alloc_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_o(alloc_valid_o),
    .alloc_idx_o  (alloc_ift_o),
    .alloc_i      (alloc_i),
    .free_i       (free_i),
    .free_idx_i   (free_ift_i),
    .used_o       (used_o)
);

bind lug_tracker_pool lug_alloc_props #(
    .Entries(lug_cfg_pkg::NumBlocks)
) u_alloc_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_o(alloc_valid_o),
    .alloc_idx_o  (alloc_blk_o),
    .alloc_i      (alloc_i),
    .free_i       (free_i),
    .free_idx_i   (free_blk_i),
    .used_o       (used_o)
);
