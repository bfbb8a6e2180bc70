`include "lug_assert.svh"

module lug_rx_merge
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // only the QPN base is read
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t glb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    // only the scheduler uses the error code
    /* verilator lint_off UNUSEDSIGNAL */
    input  qp_state_evt_t qp_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // checked headers of every plane
    input  logic      [NumPlanes-1:0] in_valid_i,
    output logic      [NumPlanes-1:0] in_ready_o,
    input  rx_entry_t [NumPlanes-1:0] in_i,

    output logic    dl_valid_o,
    input  logic    dl_ready_i,
    output rx_hdr_t dl_o,
    output logic    trk_valid_o,
    input  logic    trk_ready_i,
    output rx_hdr_t trk_o,
    output logic    fb_valid_o,
    input  logic    fb_ready_i,
    output rx_hdr_t fb_o,
    output logic    path_valid_o,
    input  logic    path_ready_i,
    output rx_hdr_t path_o,

    // ledger fates of frames holding lines
    output logic [NumPlanes-1:0]              fate_valid_o,
    output logic [NumPlanes-1:0][LedgerW-1:0] fate_slot_o,
    output logic [NumPlanes-1:0]              fate_dl_o,

    output logic [NumPlanes-1:0] dispatched_o,
    output logic [NumPlanes-1:0] drop_qp_o,
    output logic [NumPlanes-1:0] drop_full_o
);

  localparam int unsigned DlDepth = 8;
  localparam int unsigned TrkDepth = 32;
  localparam int unsigned CtrlDepth = 4;

  // qp readiness, from the state events
  logic [NumQp-1:0] qp_ready_q;
  logic evt_ready_q;

  assign qp_evt_ready_o = evt_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qp_ready_q  <= '0;
      evt_ready_q <= 1'b0;
    end else begin
      evt_ready_q <= 1'b1;
      if (qp_evt_valid_i && evt_ready_q) begin
        qp_ready_q[qp_evt_i.qp] <= qp_evt_i.state == QpReady;
      end
    end
  end

  // M0: one plane per cycle, round robin
  logic [NumPlanes-1:0] grant;
  logic [PlaneSelW-1:0] grant_idx;
  logic grant_valid;

  lug_rr_arb #(
      .N(NumPlanes)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (in_valid_i),
      .advance_i  (grant_valid),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  assign in_ready_o = grant;

  // M1: queue index, readiness and dispatch
  logic m1_valid_q;
  // the ICRC fields are spent by now
  /* verilator lint_off UNUSEDSIGNAL */
  rx_entry_t m1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QpnW-1:0] m1_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid) begin
      m1_q <= in_i[grant_idx];
    end
  end

  assign m1_index = m1_q.dest_qp - glb_i.qpn_base;

  logic qp_ok;
  logic in_range;
  logic [QpW-1:0] qp;
  rx_hdr_t hdr;
  logic [3:0] push_want;
  logic [3:0] push_ready;
  logic pushed;

  assign qp = m1_index[QpW-1:0];
  assign in_range = m1_index[QpnW-1:QpW] == '0;

  always_comb begin
    if (m1_q.needs_qp) begin
      qp_ok = in_range && qp_ready_q[qp] && m1_q.dest_qp != EndpointQpn;
    end else begin
      qp_ok = m1_q.dest_qp == EndpointQpn;
    end
    hdr = m1_q.hdr;
    hdr.qp_valid = m1_q.needs_qp && qp_ok;
    hdr.qp = m1_q.needs_qp ? qp : '0;
    push_want = '0;
    if (m1_valid_q && qp_ok) begin
      push_want[0] = m1_q.dest == DestDl;
      push_want[1] = m1_q.dest == DestTrk;
      push_want[2] = m1_q.dest == DestFb;
      push_want[3] = m1_q.dest == DestPath;
    end
  end

  assign pushed = (push_want & push_ready) != '0;

  // wide entries go to the RAM wrapper to keep flop arrays under 4,096 bits
  lug_fifo_ram #(
      .Depth(DlDepth),
      .Width($bits(rx_hdr_t))
  ) u_dl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_want[0] && push_ready[0]),
      .push_ready_o(push_ready[0]),
      .push_data_i (hdr),
      .pop_valid_o (dl_valid_o),
      .pop_ready_i (dl_ready_i),
      .pop_data_o  (dl_o),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // deep enough for the tracker to fall behind SACKs from every plane, since
  // it spends a cycle per window block and per freed PSN on each one
  lug_fifo_ram #(
      .Depth(TrkDepth),
      .Width($bits(rx_hdr_t))
  ) u_trk_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_want[1] && push_ready[1]),
      .push_ready_o(push_ready[1]),
      .push_data_i (hdr),
      .pop_valid_o (trk_valid_o),
      .pop_ready_i (trk_ready_i),
      .pop_data_o  (trk_o),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lug_fifo #(
      .Depth(CtrlDepth),
      .Width($bits(rx_hdr_t))
  ) u_fb_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_want[2] && push_ready[2]),
      .push_ready_o(push_ready[2]),
      .push_data_i (hdr),
      .pop_valid_o (fb_valid_o),
      .pop_ready_i (fb_ready_i),
      .pop_data_o  (fb_o),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lug_fifo #(
      .Depth(CtrlDepth),
      .Width($bits(rx_hdr_t))
  ) u_path_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_want[3] && push_ready[3]),
      .push_ready_o(push_ready[3]),
      .push_data_i (hdr),
      .pop_valid_o (path_valid_o),
      .pop_ready_i (path_ready_i),
      .pop_data_o  (path_o),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // fates and statistics of the plane the header came from
  logic [PlaneSelW-1:0] plane;

  assign plane = PlaneSelW'(m1_q.hdr.plane);

  always_comb begin
    fate_valid_o = '0;
    fate_slot_o  = '0;
    fate_dl_o    = '0;
    dispatched_o = '0;
    drop_qp_o    = '0;
    drop_full_o  = '0;
    if (m1_valid_q) begin
      fate_valid_o[plane] = m1_q.has_lines;
      fate_slot_o[plane]  = m1_q.slot;
      fate_dl_o[plane]    = pushed && m1_q.dest == DestDl;
      dispatched_o[plane] = pushed;
      drop_qp_o[plane]    = !qp_ok;
      drop_full_o[plane]  = qp_ok && !pushed;
    end
  end

  `LUG_ASSERT_KNOWN(qp_evt_known, qp_evt_valid_i)
  `LUG_ASSERT(grant_takes_valid, (grant & ~in_valid_i) == '0)
  `LUG_ASSERT(one_dest, $onehot0(push_want))
  `LUG_ASSERT(known_dest, !m1_valid_q || m1_q.dest != DestNone)
  `LUG_ASSERT(lines_only_for_data, !m1_valid_q || !m1_q.has_lines || m1_q.dest == DestDl)
  `LUG_ASSERT_HANDSHAKE(dl_hold, dl_valid_o, dl_ready_i, dl_o)
  `LUG_ASSERT_HANDSHAKE(trk_hold, trk_valid_o, trk_ready_i, trk_o)
  `LUG_ASSERT_HANDSHAKE(fb_hold, fb_valid_o, fb_ready_i, fb_o)
  `LUG_ASSERT_HANDSHAKE(path_hold, path_valid_o, path_ready_i, path_o)

endmodule
