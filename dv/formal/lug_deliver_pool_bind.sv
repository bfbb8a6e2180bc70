bind lug_deliver_pool lug_deliver_pool_props #(
    .Blocks(lug_cfg_pkg::NumBlocks),
    .Slots (lug_deliver_pkg::WinSlots)
) u_pool_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stash_o        (stash_o),
    .stash_count_o  (stash_count_o),
    .take_i         (take_i),
    .release_valid_i(release_valid_i),
    .release_map_i  (release_i.map),
    .release_mask_i (release_i.mask),
    .release_room_o (release_room_o),
    .list_push      (list_push),
    .list_pops      (lug_deliver_pkg::StashW'(refill_listed)),
    .drain_blk      (drain_blk),
    .fresh_q        (fresh_q),
    .used_o         (used_o)
);
