`include "lug_assert.svh"

module lug_sched_ctrl
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic odd_i,

    input  logic      fb_ctrl_valid_i,
    output logic      fb_ctrl_ready_o,
    input  ctrl_req_t fb_ctrl_i,
    input  logic      trk_ctrl_valid_i,
    output logic      trk_ctrl_ready_o,
    input  ctrl_req_t trk_ctrl_i,
    input  logic      path_ctrl_valid_i,
    output logic      path_ctrl_ready_o,
    input  ctrl_req_t path_ctrl_i,

    output logic      ctrl_valid_o,
    input  logic      ctrl_ready_i,
    output ctrl_req_t ctrl_o,

    output logic slot_taken_o
);

  localparam int unsigned CtrlSrcs = 3;

  logic [CtrlSrcs-1:0] ctrl_valid;
  logic [CtrlSrcs-1:0] ctrl_ready;
  ctrl_req_t [CtrlSrcs-1:0] ctrl_in;
  logic [1:0] ctrl_last_q;
  logic ctrl_push_ready;
  logic ctrl_push;
  ctrl_req_t ctrl_push_data;
  logic [1:0] ctrl_count;

  assign ctrl_valid = {path_ctrl_valid_i, trk_ctrl_valid_i, fb_ctrl_valid_i};
  assign ctrl_in = {path_ctrl_i, trk_ctrl_i, fb_ctrl_i};

  // round robin from the source after the last winner, granted in the even cycle before the
  // odd cycle that takes the request, so the readies come from registers
  logic [CtrlSrcs-1:0] ctrl_grant;
  logic [CtrlSrcs-1:0] ctrl_grant_q;
  logic ctrl_room_next;

  assign ctrl_room_next = 32'(ctrl_count) - 32'(ctrl_valid_o && ctrl_ready_i) < 2;

  always_comb begin
    for (int i = 0; i < CtrlSrcs; i++) begin
      logic ahead;
      ahead = 1'b0;
      for (int d = 1; d < CtrlSrcs; d++) begin
        int j;
        j = (i + CtrlSrcs - d) % CtrlSrcs;
        // j comes before i when it lies between the last winner and i
        if (((j + CtrlSrcs - int'(ctrl_last_q) - 1) % CtrlSrcs) <
            ((i + CtrlSrcs - int'(ctrl_last_q) - 1) % CtrlSrcs)) begin
          ahead |= ctrl_valid[j];
        end
      end
      ctrl_grant[i] = !odd_i && ctrl_room_next && ctrl_valid[i] && !ahead;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_grant_q <= '0;
    end else begin
      ctrl_grant_q <= ctrl_grant;
    end
  end

  // the readies leave from their own copy of the grant, which has a light load
  logic [CtrlSrcs-1:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= ctrl_grant;
    end
  end

  assign ctrl_ready = ready_q;
  assign {path_ctrl_ready_o, trk_ctrl_ready_o, fb_ctrl_ready_o} = ctrl_ready;
  assign ctrl_push = |ctrl_grant_q;
  assign slot_taken_o = ctrl_push;

  always_comb begin
    ctrl_push_data = ctrl_in[0];
    for (int i = 0; i < CtrlSrcs; i++) begin
      if (ctrl_grant_q[i]) begin
        ctrl_push_data = ctrl_in[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_last_q <= 2'(CtrlSrcs - 1);
    end else begin
      for (int i = 0; i < CtrlSrcs; i++) begin
        if (ctrl_grant_q[i]) begin
          ctrl_last_q <= 2'(i);
        end
      end
    end
  end

  lug_fifo #(
      .Depth(2),
      .Width($bits(ctrl_req_t))
  ) u_ctrl_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(ctrl_push),
      .push_ready_o(ctrl_push_ready),
      .push_data_i (ctrl_push_data),
      .pop_valid_o (ctrl_valid_o),
      .pop_ready_i (ctrl_ready_i),
      .pop_data_o  (ctrl_o),
      .count_o     (ctrl_count)
  );

  `LUG_ASSERT(ready_copy_agrees, ready_q == ctrl_grant_q)
  `LUG_ASSERT(ctrl_count_in_range, 32'(ctrl_count) <= 2)
  `LUG_ASSERT(granted_ctrl_offered, (ctrl_grant_q & ~ctrl_valid) == '0)
  `LUG_ASSERT(ctrl_room_as_predicted, !ctrl_push || ctrl_push_ready)
  `LUG_ASSERT_ONEHOT0(one_ctrl_grant, ctrl_valid & ctrl_ready)
  `LUG_ASSERT_HANDSHAKE(ctrl_hold, ctrl_valid_o, ctrl_ready_i, ctrl_o)
  `LUG_ASSERT_KNOWN(ctrl_valid_known, ctrl_valid_o)

endmodule
