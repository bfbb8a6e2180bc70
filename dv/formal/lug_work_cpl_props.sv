`include "lug_formal.svh"

// Bound into the work engine's completion side. After a QP's init, its
// completions must leave in the order of its message reports, each only once
// the placed-through PSN has passed the message, and the placed-through PSN
// read back must be the highest one reported. In the solver one free QP is
// watched and the k-th report, k chosen by the solver, is followed; in
// simulation every QP is checked against a queue.
module lug_work_cpl_props
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic       [NumQp-1:0]  live_i,
    input logic                    hand_valid_i,
    input logic                    hand_ready_o,
    input hand_t                   hand_i,
    input logic                    placed_valid_i,
    input logic                    placed_ready_o,
    input placed_evt_t             placed_i,
    input logic                    ctl_valid_i,
    input logic                    ctl_ready_o,
    input logic                    ctl_go_i,
    input list_ctl_t               ctl_i,
    input logic                    cfg_valid_i,
    input logic                    cfg_ready_o,
    input logic       [  QpW-1:0]  cfg_qp_i,
    input logic                    cfg_done_o,
    input cpl_row_t                cfg_row_o,
    input logic                    fill_valid_o,
    input logic                    fill_ready_i,
    input fill_t                   fill_o
);

  logic hand_take;
  logic placed_take;
  logic init_take;
  logic cqe_out;
  logic cfg_take_q;
  logic [QpW-1:0] cfg_qp_q;

  assign hand_take   = hand_valid_i && hand_ready_o;
  assign placed_take = placed_valid_i && placed_ready_o;
  assign init_take   = ctl_valid_i && ctl_ready_o && ctl_go_i && ctl_i.op == ListCtlInit;
  assign cqe_out     = fill_valid_o && fill_ready_i && fill_o.kind == FillCqe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_take_q <= 1'b0;
    end else begin
      cfg_take_q <= cfg_valid_i && cfg_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_valid_i && cfg_ready_o) begin
      cfg_qp_q <= cfg_qp_i;
    end
  end

`ifdef FORMAL
  localparam int unsigned CountW = MsgW + 1;
  localparam int unsigned OffsetW = PsnW - 2;

  // the watched QP and report have no reset, so they start free and never change
  logic [QpW-1:0] watch_q;
  logic [CountW-1:0] pick_q;
  logic [NumQp-1:0] inited_q;
  logic [MsgEntries-1:0] used_q;
  logic [PsnW-1:0] base_q;
  logic [PsnW-1:0] placed_q;
  logic [PsnW-1:0] last_done_q;
  logic [CountW-1:0] done_count_q;
  logic [CountW-1:0] cqe_count_q;
  logic picked_q;
  logic [MsgW-1:0] pick_msg_q;
  logic [PsnW-1:0] pick_psn_q;
  logic watched_init;
  logic watched_done;
  logic watched_placed;
  logic watched_cqe;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
    pick_q  <= pick_q;
  end

  assign watched_init   = init_take && ctl_i.qp == watch_q;
  assign watched_done   = hand_take && hand_i.kind == HandDone && hand_i.qp == watch_q &&
      inited_q[watch_q];
  assign watched_placed = placed_take && placed_i.qp == watch_q && inited_q[watch_q];
  assign watched_cqe    = cqe_out && fill_o.qp == watch_q && inited_q[watch_q];

  // offsets from the starting PSN, so that serial order is plain order
  function automatic logic [PsnW-1:0] offset(input logic [PsnW-1:0] psn);
    return psn - base_q;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inited_q <= '0;
      used_q <= '0;
      done_count_q <= '0;
      cqe_count_q <= '0;
      picked_q <= 1'b0;
    end else begin
      if (init_take) begin
        inited_q[ctl_i.qp] <= 1'b1;
      end
      if (hand_take && hand_i.kind == HandDone) begin
        used_q[hand_i.msg] <= 1'b1;
      end
      if (watched_done) begin
        done_count_q <= done_count_q + 1'b1;
        if (done_count_q == pick_q) begin
          picked_q <= 1'b1;
        end
      end
      if (watched_cqe) begin
        cqe_count_q <= cqe_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (watched_init) begin
      base_q <= ctl_i.psn;
      placed_q <= ctl_i.psn;
      last_done_q <= ctl_i.psn;
    end
    if (watched_placed && offset(placed_i.placed_psn) > offset(placed_q)) begin
      placed_q <= placed_i.placed_psn;
    end
    if (watched_done) begin
      last_done_q <= hand_i.psn;
    end
    if (watched_done && done_count_q == pick_q) begin
      pick_msg_q <= hand_i.msg;
      pick_psn_q <= hand_i.psn;
    end
  end

  // a bounded run on the watched QP alone: it starts with an init and stays
  // live, it is never flushed or reset, messages are not reused, and its
  // PSNs stay in a quarter of the PSN space above its start and rise from
  // report to report
  `LUG_PROP_ASSUME(cpl_env_one_qp,
                   (!hand_valid_i || hand_i.qp == watch_q) &&
                   (!placed_valid_i || placed_i.qp == watch_q) &&
                   (!ctl_valid_i || ctl_i.qp == watch_q) &&
                   (!cfg_valid_i || cfg_qp_i == watch_q))
  `LUG_PROP_ASSUME(cpl_env_init_once, !init_take || !inited_q[ctl_i.qp])
  `LUG_PROP_ASSUME(cpl_env_live, (live_i & inited_q) == inited_q)
  `LUG_PROP_ASSUME(cpl_env_hand_after_init, !hand_valid_i || inited_q[hand_i.qp])
  `LUG_PROP_ASSUME(cpl_env_hand_done, !hand_valid_i || hand_i.kind == HandDone)
  `LUG_PROP_ASSUME(cpl_env_placed_after_init, !placed_valid_i || inited_q[placed_i.qp])
  `LUG_PROP_ASSUME(cpl_env_placed_no_flush, !placed_valid_i || !placed_i.flush)
  `LUG_PROP_ASSUME(cpl_env_ctl_init_only, !ctl_valid_i || ctl_i.op inside {ListCtlInit, ListCtlNext})
  `LUG_PROP_ASSUME(cpl_env_msg_fresh, !hand_valid_i || !used_q[hand_i.msg])
  `LUG_PROP_ASSUME(cpl_env_done_rises,
                   !(hand_valid_i && hand_i.qp == watch_q && inited_q[watch_q]) ||
                   (offset(hand_i.psn) > offset(last_done_q) &&
                    offset(hand_i.psn) < (PsnW)'(1) << OffsetW))
  `LUG_PROP_ASSUME(cpl_env_placed_near,
                   !(placed_valid_i && placed_i.qp == watch_q && inited_q[watch_q]) ||
                   offset(placed_i.placed_psn) < (PsnW)'(1) << OffsetW)

  // completions in report order, each after its placement
  `LUG_PROP_ASSERT(cpl_no_extra_cqe, !watched_cqe || cqe_count_q < done_count_q)
  `LUG_PROP_ASSERT(cpl_cqe_in_order,
                   !(watched_cqe && cqe_count_q == pick_q) || (picked_q && fill_o.msg == pick_msg_q))
  `LUG_PROP_ASSERT(cpl_cqe_after_placed,
                   !(watched_cqe && cqe_count_q == pick_q) ||
                   offset(pick_psn_q) < offset(placed_q))
  `LUG_PROP_ASSERT(cpl_placed_read_back,
                   !(cfg_take_q && cfg_done_o && cfg_qp_q == watch_q && inited_q[watch_q]) ||
                   cfg_row_o.placed == placed_q)

`else

  // every QP: a queue of reported messages from its init until a flush
  logic [MsgW-1:0] expected[NumQp][$];
  logic [PsnW-1:0] expected_psn[NumQp][$];
  logic [NumQp-1:0] tracked;
  logic [PsnW-1:0] placed_psn[NumQp];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked <= '0;
      for (int q = 0; q < NumQp; q++) begin
        expected[q].delete();
        expected_psn[q].delete();
      end
    end else begin
      if (init_take) begin
        tracked[ctl_i.qp] <= 1'b1;
        placed_psn[ctl_i.qp] <= ctl_i.psn;
        expected[ctl_i.qp].delete();
        expected_psn[ctl_i.qp].delete();
      end
      if (hand_take && hand_i.kind != HandDone) begin
        tracked[hand_i.qp] <= 1'b0;
      end
      if (hand_take && hand_i.kind == HandDone && tracked[hand_i.qp] && live_i[hand_i.qp]) begin
        expected[hand_i.qp].push_back(hand_i.msg);
        expected_psn[hand_i.qp].push_back(hand_i.psn);
      end
      if (placed_take && !placed_i.flush && tracked[placed_i.qp] &&
          psn_lt(placed_psn[placed_i.qp], placed_i.placed_psn)) begin
        placed_psn[placed_i.qp] <= placed_i.placed_psn;
      end
      if (cqe_out && tracked[fill_o.qp] && expected[fill_o.qp].size() != 0) begin
        void'(expected[fill_o.qp].pop_front());
        void'(expected_psn[fill_o.qp].pop_front());
      end
    end
  end

  logic cqe_tracked;
  logic [MsgW-1:0] cqe_expected;
  logic [PsnW-1:0] cqe_expected_psn;

  always_comb begin
    cqe_tracked = cqe_out && tracked[fill_o.qp];
    cqe_expected = '0;
    cqe_expected_psn = '0;
    if (cqe_tracked && expected[fill_o.qp].size() != 0) begin
      cqe_expected = expected[fill_o.qp][0];
      cqe_expected_psn = expected_psn[fill_o.qp][0];
    end
  end

  `LUG_PROP_ASSERT(cpl_no_extra_cqe, !cqe_tracked || expected[fill_o.qp].size() != 0)
  `LUG_PROP_ASSERT(cpl_cqe_in_order, !cqe_tracked || fill_o.msg == cqe_expected)
  `LUG_PROP_ASSERT(cpl_cqe_after_placed,
                   !cqe_tracked || psn_lt(cqe_expected_psn, placed_psn[fill_o.qp]))
  `LUG_PROP_ASSERT(cpl_placed_read_back,
                   !(cfg_take_q && cfg_done_o && tracked[cfg_qp_q]) ||
                   cfg_row_o.placed == placed_psn[cfg_qp_q])

`endif

endmodule
