module lug_tracker_alloc_formal
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
#(
    parameter bit Blocks = 1'b0
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            ift_alloc_i,
    input logic [     1:0]           ift_free_i,
    input logic [     1:0][IftW-1:0] ift_free_idx_i,
    input logic            blk_alloc_i,
    input logic            blk_free_i,
    input logic [BlkW-1:0] blk_free_idx_i
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // table ports left open are outside the property and drop out of the model
  if (!Blocks) begin : g_ift
    lug_tracker_ift u_ift (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .alloc_valid_o (),
        .alloc_ift_o   (),
        .alloc_fresh_o (),
        .alloc_i       (ift_alloc_i),
        .free_i        (ift_free_i),
        .free_ift_i    (ift_free_idx_i),
        .used_o        (),
        .state_gen_i   ('0),
        .state_psn_i   ('0),
        .rd_en_i       (1'b0),
        .rd_idx_i      ('0),
        .rd_o          (),
        .live_set_i    (1'b0),
        .live_set_ift_i('0),
        .engine_ift_i  ('0),
        .engine_live_o (),
        .wheel_ift_i   ('0),
        .wheel_live_o  (),
        .re_i          (1'b0),
        .static_re_i   (1'b0),
        .raddr_i       ('0),
        .dyn_rdata_o   (),
        .static_rdata_o(),
        .dyn_we_i      (1'b0),
        .dyn_waddr_i   ('0),
        .dyn_wdata_i   ('0),
        .static_we_i   (1'b0),
        .static_waddr_i('0),
        .static_wdata_i('0)
    );
  end else begin : g_pool
    lug_tracker_pool u_pool (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .alloc_valid_o(),
        .alloc_blk_o  (),
        .alloc_i      (blk_alloc_i),
        .free_i       (blk_free_i),
        .free_blk_i   (blk_free_idx_i),
        .used_o       (),
        .bits_re_i    (1'b0),
        .bits_raddr_i ('0),
        .bits_rdata_o (),
        .bits_we_i    (1'b0),
        .bits_waddr_i ('0),
        .bits_wdata_i ('0),
        .slot_re_i    (1'b0),
        .slot_raddr_i ('0),
        .slot_rdata_o (),
        .slot_we_i    (1'b0),
        .slot_waddr_i ('0),
        .slot_wdata_i ('0)
    );
  end

endmodule
