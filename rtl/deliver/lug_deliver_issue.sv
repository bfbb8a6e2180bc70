`include "lug_assert.svh"

module lug_deliver_issue
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_deliver_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // ticks and the idle sweep settings are read
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t glb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,
    input  logic     cfg_done_i,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic    hdr_valid_i,
    output logic    hdr_ready_o,
    // the pipeline keeps the fields of data packets only
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_hdr_t hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic           snap_req_valid_i,
    output logic           snap_req_ready_o,
    input  logic [QpW-1:0] snap_req_qp_i,
    input  logic           snap_req_probe_i,

    input logic room_i,
    input logic pipe_empty_i,
    input logic walk_busy_i,

    output logic                    phase_o,
    output logic                    issue_o,
    output dl_stage_t               op_o,
    output dl_ctx_t                 cfg_ctx_o,
    output logic                    cfg_write_o,
    output logic      [CfgRowW-1:0] cfg_wdata_o,
    output logic      [       15:0] tick_o
);

  // issue slots
  logic phase_q;
  logic started_q;

  assign phase_o = phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= 1'b0;
      started_q <= 1'b0;
    end else begin
      phase_q   <= !phase_q;
      started_q <= 1'b1;
    end
  end

  // pending requests
  logic cfg_open_q;
  logic cfg_pend_q;
  // the unit field was decoded upstream
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_req_t cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic evt_pend_q;
  // only the scheduler uses the error code
  /* verilator lint_off UNUSEDSIGNAL */
  qp_state_evt_t evt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic snap_pend_q;
  logic [QpW-1:0] snap_qp_q;
  logic snap_probe_q;

  assign cfg_req_ready_o  = started_q && !cfg_open_q;
  assign qp_evt_ready_o   = started_q && !evt_pend_q;
  assign snap_req_ready_o = started_q && !snap_pend_q;

  dl_stage_t s0;

  // ticks and the idle sweep
  logic [15:0] tick_div_q;
  logic [15:0] tick_q;
  logic [QpW-1:0] sweep_qp_q;
  logic [3:0] starve_q;
  logic sweep_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_on_q <= 1'b0;
    end else begin
      sweep_on_q <= glb_i.mpr_idle_ticks != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_div_q <= '0;
      tick_q     <= '0;
    end else if (tick_div_q + 1'b1 >= glb_i.tick_cycles) begin
      tick_div_q <= '0;
      tick_q     <= tick_q + 1'b1;
    end else begin
      tick_div_q <= tick_div_q + 1'b1;
    end
  end

  // S0: pick an operation
  logic room;
  logic issue;
  logic issue_cfg;
  logic issue_evt;
  logic issue_snap;
  logic ready_quiet_q;
  logic issue_sweep;
  logic issue_data;
  logic sweep_forced;
  logic data_slot;

  // header buffer
  // The ready leaves the unit from a flop, so no input or issue logic reaches
  // it. A header taken while no data slot is free waits in a one-entry
  // buffer, and a header taken in a free slot issues at once.
  logic hdr_full_q;
  logic hdr_ready_q;
  logic hdr_take;
  logic hdr_present;
  logic hdr_full_d;
  logic [QpW-1:0] hdr_qp_q;
  dl_pkt_t hdr_pkt;
  dl_pkt_t hdr_pkt_q;

  assign hdr_take = hdr_valid_i && hdr_ready_q;
  assign hdr_present = hdr_full_q || hdr_take;
  assign hdr_full_d = hdr_present && !issue_data;
  assign hdr_ready_o = hdr_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_full_q  <= 1'b0;
      hdr_ready_q <= 1'b0;
    end else begin
      hdr_full_q  <= hdr_full_d;
      hdr_ready_q <= !hdr_full_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_take && !issue_data) begin
      hdr_qp_q  <= hdr_i.qp;
      hdr_pkt_q <= hdr_pkt;
    end
  end

  assign room = room_i;
  assign sweep_forced = sweep_on_q && starve_q == '1;
  // The slot after a QpReady leaves the placed-through row to that event's
  // write in S2, so no snapshot or configuration request issues in it.
  assign issue_cfg = !phase_q && cfg_pend_q && !ready_quiet_q;
  assign issue_evt = !phase_q && !cfg_pend_q && evt_pend_q && pipe_empty_i && !walk_busy_i && room;
  assign issue_snap = !phase_q && !cfg_pend_q && !evt_pend_q && snap_pend_q && !ready_quiet_q;
  assign data_slot = !phase_q && !cfg_pend_q && !evt_pend_q && !snap_pend_q && !sweep_forced &&
      room && started_q;
  assign issue_data = data_slot && hdr_present;
  assign issue_sweep = !phase_q && !cfg_pend_q && !evt_pend_q && !snap_pend_q && room &&
      sweep_on_q && (sweep_forced || !hdr_present) && started_q;
  assign issue = issue_cfg || issue_evt || issue_snap || issue_data || issue_sweep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_open_q  <= 1'b0;
      cfg_pend_q  <= 1'b0;
      evt_pend_q  <= 1'b0;
      snap_pend_q <= 1'b0;
      sweep_qp_q  <= '0;
      starve_q    <= '0;
    end else begin
      if (cfg_req_valid_i && cfg_req_ready_o) begin
        cfg_open_q <= 1'b1;
        cfg_pend_q <= 1'b1;
      end else if (cfg_done_i) begin
        cfg_open_q <= 1'b0;
      end
      if (issue_cfg) begin
        cfg_pend_q <= 1'b0;
      end
      if (qp_evt_valid_i && qp_evt_ready_o) begin
        evt_pend_q <= 1'b1;
      end else if (issue_evt) begin
        evt_pend_q <= 1'b0;
      end
      if (snap_req_valid_i && snap_req_ready_o) begin
        snap_pend_q <= 1'b1;
      end else if (issue_snap) begin
        snap_pend_q <= 1'b0;
      end
      if (issue_sweep) begin
        sweep_qp_q <= (32'(sweep_qp_q) == NumQp - 1) ? '0 : sweep_qp_q + 1'b1;
        starve_q   <= '0;
      end else if (issue_data && sweep_on_q) begin
        starve_q <= starve_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_req_valid_i && cfg_req_ready_o) begin
      cfg_q <= cfg_req_i;
    end
    if (qp_evt_valid_i && qp_evt_ready_o) begin
      evt_q <= qp_evt_i;
    end
    if (snap_req_valid_i && snap_req_ready_o) begin
      snap_qp_q <= snap_req_qp_i;
      snap_probe_q <= snap_req_probe_i;
    end
  end

  // data header fields; TSETH shifts RETH and ImmDt when present
  // reserved fields and the flags of METH are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  meth_t meth;
  tseth_t tseth;
  /* verilator lint_on UNUSEDSIGNAL */
  reth_t reth;
  logic [31:0] imm_data;

  always_comb begin
    meth  = meth_t'(hdr_i.ext[ExtHdrW-1-:$bits(meth_t)]);
    tseth = tseth_t'(hdr_i.ext[ExtHdrW-8*MethBytes-1-:$bits(tseth_t)]);
    if (hdr_i.tsh) begin
      reth = reth_t'(hdr_i.ext[ExtHdrW-8*(MethBytes+TsethBytes)-1-:$bits(reth_t)]);
      imm_data = hdr_i.ext[ExtHdrW-8*(MethBytes+TsethBytes+RethBytes)-1-:32];
    end else begin
      reth = reth_t'(hdr_i.ext[ExtHdrW-8*MethBytes-1-:$bits(reth_t)]);
      imm_data = hdr_i.ext[ExtHdrW-8*(MethBytes+RethBytes)-1-:32];
    end
  end

  assign hdr_pkt = '{
          plane: hdr_i.plane,
          trimmed: hdr_i.trimmed,
          no_buf: hdr_i.no_buf,
          imm: hdr_i.opcode == OpWriteImm,
          psn: hdr_i.psn,
          ev: hdr_i.ev,
          path: meth.path,
          ecn_ce: hdr_i.ecn == 2'b11,
          len: hdr_i.len,
          buf_line: hdr_i.buf_line,
          arrival_ts: hdr_i.arrival_ts,
          tx_ts: hdr_i.tsh ? tseth.ts : '0,
          attempt: meth.attempt,
          last_psn: meth.last_psn,
          imm_msn: meth.imm_msn,
          va: reth.va,
          rkey: reth.rkey,
          dma_len: reth.dma_len,
          imm_data: imm_data
      };

  // QP liveness, in flops so that reset needs no pass over the rows
  logic [NumQp-1:0] live_q;
  // QPs made ready since reset; the mark count in any other state row is unknown
  logic [NumQp-1:0] used_q;

  // cfg decode
  logic cfg_qp_row;
  logic cfg_unit_row;
  // this unit keeps six fields of the context
  /* verilator lint_off UNUSEDSIGNAL */
  qpc_t cfg_qpc;
  /* verilator lint_on UNUSEDSIGNAL */
  dl_ctx_t cfg_ctx;

  assign cfg_qp_row = 32'(cfg_q.index) < NumQp;
  assign cfg_unit_row = cfg_q.table_id == TblStats && cfg_q.index == StatsUnitRow;
  assign cfg_qpc = qpc_t'(cfg_q.wdata[$bits(qpc_t)-1:0]);
  assign cfg_ctx = '{
          rx_base: cfg_qpc.rx_base,
          rx_len: cfg_qpc.rx_len,
          rx_rkey: cfg_qpc.rx_rkey,
          imm_ring_base: cfg_qpc.imm_ring_base,
          imm_ring_log2: cfg_qpc.imm_ring_log2,
          mpr_max_blocks: cfg_qpc.mpr_max_blocks
      };

  always_comb begin
    s0 = '0;
    if (issue_cfg) begin
      s0.qp = QpW'(cfg_q.index);
      s0.wr_stats = stats_of_row(cfg_q.wdata[95:0]);
      s0.cfg_unit = cfg_unit_row;
      s0.op = DlCfgAnswer;
      s0.cfg_err = !cfg_unit_row;
      if (cfg_q.table_id == TblQpc && cfg_qp_row) begin
        s0.op = cfg_q.write ? DlQpcWrite : DlQpcRead;
        s0.cfg_err = 1'b0;
      end else if (cfg_q.table_id == TblStats && cfg_qp_row) begin
        s0.op = cfg_q.write ? DlStatWrite : DlStatRead;
        s0.cfg_err = 1'b0;
      end
    end else if (issue_evt) begin
      s0.qp = evt_q.qp;
      s0.pkt.psn = evt_q.rx_psn;
      case (evt_q.state)
        QpReady: s0.op = DlReady;
        QpError: s0.op = DlClose;
        default: s0.op = DlReset;
      endcase
    end else if (issue_snap) begin
      s0.op = DlSnap;
      s0.qp = snap_qp_q;
      s0.probe = snap_probe_q;
    end else if (issue_data) begin
      s0.op  = DlData;
      s0.qp  = hdr_full_q ? hdr_qp_q : hdr_i.qp;
      s0.pkt = hdr_full_q ? hdr_pkt_q : hdr_pkt;
    end else if (issue_sweep) begin
      s0.op = DlSweep;
      s0.qp = sweep_qp_q;
    end
    s0.live = live_q[s0.qp];
    s0.used = used_q[s0.qp];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      used_q <= '0;
      ready_quiet_q <= 1'b0;
    end else begin
      if (issue_evt) begin
        live_q[evt_q.qp] <= evt_q.state == QpReady || (evt_q.state == QpError && live_q[evt_q.qp]);
        ready_quiet_q <= evt_q.state == QpReady;
      end else if (!phase_q) begin
        ready_quiet_q <= 1'b0;
      end
      if (issue_evt && evt_q.state == QpReady) begin
        used_q[evt_q.qp] <= 1'b1;
      end
    end
  end

  assign issue_o = issue;
  assign op_o = s0;
  assign cfg_ctx_o = cfg_ctx;
  assign cfg_write_o = cfg_q.write;
  assign cfg_wdata_o = cfg_q.wdata;
  assign tick_o = tick_q;

  `LUG_ASSERT_KNOWN(inputs_known, {cfg_req_valid_i, qp_evt_valid_i, hdr_valid_i, snap_req_valid_i})
  `LUG_ASSERT(one_issue, $onehot0({issue_cfg, issue_evt, issue_snap, issue_data, issue_sweep}))
  `LUG_ASSERT(issue_on_even, !issue || !phase_q)
  `LUG_ASSERT(data_has_qp, !hdr_take || hdr_i.qp_valid)
  `LUG_ASSERT(take_when_empty, !hdr_take || !hdr_full_q)
  `LUG_ASSERT(evt_alone, !issue_evt || pipe_empty_i)
  `LUG_ASSERT_HANDSHAKE(hdr_hold, hdr_valid_i, hdr_ready_o, hdr_i)

endmodule
