`include "lug_formal.svh"

// Bound into lug_ctrl_qp. In the solver one free QP is watched; in
// simulation every QP has its own expected state.
module lug_ctrl_qp_props
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_ctrl_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         cmd_valid_i,
    input qp_cmd_t                      cmd_i,
    input logic                         cmd_done_o,
    input logic                         state_rd_gnt_o,
    input logic          [     QpW-1:0] state_rd_qp_i,
    input logic                         state_rd_valid_o,
    input qp_state_e                    state_rd_o,
    input logic          [NumUnits-1:0] qp_evt_valid_o,
    input logic          [NumUnits-1:0] qp_evt_ready_i,
    input qp_state_evt_t                qp_evt_o,
    input logic                         own_evt_valid_o,
    input logic                         own_evt_ready_i,
    input evt_t                         own_evt_o
);

  logic any_valid_q;
  logic evt_start;
  logic [NumUnits-1:0] taken_q;
  logic post_pending_q;
  logic [QpW-1:0] post_qp_q;
  logic cmd_waiting_q;
  qp_cmd_t cmd_q;
  qp_state_evt_t evt_q;
  logic evt_watched;
  qp_state_e evt_before;
  logic evt_errored;
  logic evt_legal;
  logic rd_watched;
  qp_state_e rd_now;
  logic rd_watched_q;
  qp_state_e rd_expected_q;

  // an event starts when a valid rises; events are separated by idle cycles
  assign evt_start = (|qp_evt_valid_o) && !any_valid_q;

  // reset to ready, ready to error, error to reset
  assign evt_legal = (qp_evt_o.state == QpReady && evt_before == QpReset) ||
      (qp_evt_o.state == QpError && evt_before == QpReady) ||
      (qp_evt_o.state == QpReset && evt_before == QpError);

`ifdef FORMAL
  // the watched QP has no reset, so it starts free and never changes
  logic [QpW-1:0] watch_q;
  qp_state_e state_q;
  logic errored_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  assign evt_watched = qp_evt_o.qp == watch_q;
  assign evt_before = state_q;
  assign evt_errored = errored_q;
  assign rd_watched = state_rd_qp_i == watch_q;
  assign rd_now = (evt_start && evt_watched) ? qp_evt_o.state : state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= QpReset;
      errored_q <= 1'b0;
    end else if (evt_start && evt_watched) begin
      state_q <= qp_evt_o.state;
      if (qp_evt_o.state == QpReady) begin
        errored_q <= 1'b0;
      end else if (qp_evt_o.state == QpError) begin
        errored_q <= 1'b1;
      end
    end
  end
`else
  qp_state_e state_q[NumQp];
  logic [NumQp-1:0] errored_q;

  assign evt_watched = 1'b1;
  assign evt_before = state_q[qp_evt_o.qp];
  assign evt_errored = errored_q[qp_evt_o.qp];
  assign rd_watched = 1'b1;
  assign rd_now = (evt_start && qp_evt_o.qp == state_rd_qp_i) ? qp_evt_o.state :
      state_q[state_rd_qp_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumQp; q++) begin
        state_q[q] <= QpReset;
      end
      errored_q <= '0;
    end else if (evt_start) begin
      state_q[qp_evt_o.qp] <= qp_evt_o.state;
      if (qp_evt_o.state == QpReady) begin
        errored_q[qp_evt_o.qp] <= 1'b0;
      end else if (qp_evt_o.state == QpError) begin
        errored_q[qp_evt_o.qp] <= 1'b1;
      end
    end
  end
`endif

  // event takes and error posts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_valid_q    <= 1'b0;
      taken_q        <= '0;
      post_pending_q <= 1'b0;
      post_qp_q      <= '0;
      cmd_waiting_q  <= 1'b0;
      rd_watched_q   <= 1'b0;
    end else begin
      any_valid_q <= |qp_evt_valid_o;
      taken_q <= (evt_start ? '0 : taken_q) | (qp_evt_valid_o & qp_evt_ready_i);
      if (evt_start && qp_evt_o.state == QpError) begin
        post_pending_q <= 1'b1;
        post_qp_q      <= qp_evt_o.qp;
      end else if (own_evt_valid_o && own_evt_ready_i) begin
        post_pending_q <= 1'b0;
      end
      cmd_waiting_q <= cmd_valid_i && !cmd_done_o;
      rd_watched_q  <= state_rd_gnt_o && rd_watched;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_q <= cmd_i;
    evt_q <= qp_evt_o;
    if (state_rd_gnt_o) begin
      rd_expected_q <= rd_now;
    end
  end

  // software holds its command until done
  `LUG_PROP_ASSUME(qp_cmd_held, !cmd_waiting_q || (cmd_valid_i && cmd_i == cmd_q))
  `LUG_PROP_ASSUME(qp_cmd_target_known, !cmd_valid_i || cmd_i.target != qp_state_e'(2'd3))

  // transitions
  `LUG_PROP_ASSERT(qp_transition_legal, !(evt_start && evt_watched) || evt_legal)
  `LUG_PROP_ASSERT(qp_error_once,
                   !(evt_start && evt_watched && qp_evt_o.state == QpError) || !evt_errored)

  // every unit takes each event exactly once
  `LUG_PROP_ASSERT(qp_evt_not_repeated, (qp_evt_valid_o & taken_q) == '0 || evt_start)
  `LUG_PROP_ASSERT(qp_evt_taken_by_all, !(any_valid_q && !(|qp_evt_valid_o)) || &taken_q)
  `LUG_PROP_ASSERT(qp_evt_stable, !(any_valid_q && |qp_evt_valid_o) || qp_evt_o == evt_q)

  // one error event per move to error, before the next transition
  `LUG_PROP_ASSERT(qp_post_expected, !own_evt_valid_o || post_pending_q)
  `LUG_PROP_ASSERT(
      qp_post_matches,
      !own_evt_valid_o || (own_evt_o.code == EvtQpError && own_evt_o.index == 16'(post_qp_q)))
  `LUG_PROP_ASSERT(qp_post_before_next, !(evt_start && post_pending_q))

  // readback
  `LUG_PROP_ASSERT(qp_readback, !(state_rd_valid_o && rd_watched_q) || state_rd_o == rd_expected_q)

endmodule

bind lug_ctrl_qp lug_ctrl_qp_props u_ctrl_qp_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cmd_valid_i     (cmd_valid_i),
    .cmd_i           (cmd_i),
    .cmd_done_o      (cmd_done_o),
    .state_rd_gnt_o  (state_rd_gnt_o),
    .state_rd_qp_i   (state_rd_qp_i),
    .state_rd_valid_o(state_rd_valid_o),
    .state_rd_o      (state_rd_o),
    .qp_evt_valid_o  (qp_evt_valid_o),
    .qp_evt_ready_i  (qp_evt_ready_i),
    .qp_evt_o        (qp_evt_o),
    .own_evt_valid_o (own_evt_valid_o),
    .own_evt_ready_i (own_evt_ready_i),
    .own_evt_o       (own_evt_o)
);
