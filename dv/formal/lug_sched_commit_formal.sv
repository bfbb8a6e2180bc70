module lug_sched_commit_formal
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic         [    TsW-1:0] now_i,
    input logic                       entry_valid_i,
    input sched_entry_t               entry_i,
    input logic         [MsgLenW-1:0] entry_offset_i,
    input logic                       msg_valid_i,
    input msg_t                       msg_i,
    input logic                       close_valid_i,
    input logic         [    QpW-1:0] close_qp_i,
    input logic                       yield_i,
    input logic                       nonturn_i,
    input logic                       slot_taken_i,
    input logic                       cfg_write_i,
    input logic         [    QpW-1:0] cfg_qp_i,
    input sched_qpc_t                 cfg_qpc_i,
    input logic                       fb_ready_i,
    input logic                       push_ready_i,
    input logic                       cmd_ready_i,
    input logic                       done_ready_i,
    input logic         [        1:0] ift_ret_i,
    input logic         [        1:0] blk_ret_i,
    input logic         [        1:0] line_ret_i,
    input logic                       pin_release_i,
    input logic                       tag_valid_i,
    input line_tag_t                  tag_i,
    input ift_state_t                 ift_rd_i
);

  logic first_q = 1'b1;
  logic odd_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // slot phase as in lug_sched
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q <= 1'b0;
    end else begin
      odd_q <= !odd_q;
    end
  end

  // the configuration lane writes only in odd cycles
  always_comb begin
    if (!odd_q) begin
      assume (!cfg_write_i);
    end
  end

  // outputs are observed by the bound properties
  lug_sched_back u_back (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .odd_i         (odd_q),
      .entry_valid_i (entry_valid_i),
      .entry_ready_o (),
      .entry_i       (entry_i),
      .entry_offset_i(entry_offset_i),
      .msg_valid_i   (msg_valid_i),
      .msg_ready_o   (),
      .msg_i         (msg_i),
      .close_valid_i (close_valid_i),
      .close_qp_i    (close_qp_i),
      .yield_i       (yield_i || nonturn_i),
      .slot_taken_i  (slot_taken_i),
      .cfg_write_i   (cfg_write_i),
      .cfg_qp_i      (cfg_qp_i),
      .cfg_qpc_i     (cfg_qpc_i),
      .row_we_o      (),
      .row_qp_o      (),
      .row_o         (),
      .busy_valid_o  (),
      .busy_qp_o     (),
      .fb_valid_o    (),
      .fb_ready_i    (fb_ready_i),
      .fb_o          (),
      .push_valid_o  (),
      .push_ready_i  (push_ready_i),
      .push_qp_o     (),
      .cmd_valid_o   (),
      .cmd_ready_i   (cmd_ready_i),
      .cmd_o         (),
      .done_valid_o  (),
      .done_ready_i  (done_ready_i),
      .done_o        (),
      .ift_ret_i     (ift_ret_i),
      .blk_ret_i     (blk_ret_i),
      .line_ret_i    (line_ret_i),
      .pin_release_i (pin_release_i),
      .tag_valid_i   (tag_valid_i),
      .tag_i         (tag_i),
      .reread_o      (),
      .reread_idx_o  (),
      .ift_rd_i      (ift_rd_i),
      .stats_o       (),
      .credits_o     ()
  );

endmodule
