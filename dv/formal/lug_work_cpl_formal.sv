module lug_work_cpl_formal
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic    [NumQp-1:0] live_i,
    input logic                hand_valid_i,
    input hand_t               hand_i,
    input logic                placed_valid_i,
    input placed_evt_t         placed_i,
    input logic                ctl_valid_i,
    input logic                ctl_go_i,
    input list_ctl_t           ctl_i,
    input logic    [  QpW-1:0] walk_qp_i,
    input logic                cfg_valid_i,
    input logic    [  QpW-1:0] cfg_qp_i,
    input logic                fill_ready_i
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

  lug_work_cpl u_cpl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live_i),
      .hand_valid_i      (hand_valid_i),
      .hand_ready_o      (),
      .hand_i            (hand_i),
      .placed_valid_i    (placed_valid_i),
      .placed_ready_o    (),
      .placed_i          (placed_i),
      .ctl_valid_i       (ctl_valid_i),
      .ctl_ready_o       (),
      .ctl_go_i          (ctl_go_i),
      .ctl_i             (ctl_i),
      .ctl_done_o        (),
      .ctl_next_o        (),
      .start_done_o      (),
      .start_head_o      (),
      .start_count_o     (),
      .start_last_o      (),
      .start_held_valid_o(),
      .start_held_o      (),
      .start_cpl_idx_o   (),
      .walk_qp_i         (walk_qp_i),
      .walk_busy_o       (),
      .cfg_valid_i       (cfg_valid_i),
      .cfg_ready_o       (),
      .cfg_qp_i          (cfg_qp_i),
      .cfg_done_o        (),
      .cfg_row_o         (),
      .fill_valid_o      (),
      .fill_ready_i      (fill_ready_i),
      .fill_o            ()
  );

endmodule
