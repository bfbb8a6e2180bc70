`include "lug_assert.svh"

module lug_ctrl_qp
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // error requests
    input  logic     [NumErrSrcs-1:0] err_valid_i,
    output logic     [NumErrSrcs-1:0] err_ready_o,
    input  err_req_t [NumErrSrcs-1:0] err_i,

    // software command, held until done
    input  logic    cmd_valid_i,
    input  qp_cmd_t cmd_i,
    output logic    cmd_done_o,
    output logic    cmd_refused_o,

    // state readback, data the cycle after the grant
    input  logic                state_rd_req_i,
    input  logic      [QpW-1:0] state_rd_qp_i,
    output logic                state_rd_gnt_o,
    output logic                state_rd_valid_o,
    output qp_state_e           state_rd_o,

    // state check of the table engine, ahead of the readback
    input  logic                chk_req_i,
    input  logic      [QpW-1:0] chk_qp_i,
    output logic                chk_gnt_o,
    output logic                chk_valid_o,
    output qp_state_e           chk_state_o,

    // starting PSNs, written by the table engine and read back through it
    input  logic              psn_we_i,
    input  logic    [QpW-1:0] psn_wqp_i,
    input  qp_psn_t           psn_wdata_i,
    input  logic              psn_rd_req_i,
    input  logic    [QpW-1:0] psn_rd_qp_i,
    output logic              psn_rd_gnt_o,
    output logic              psn_rd_valid_o,
    output qp_psn_t           psn_rd_o,

    // broadcast to every unit
    output logic          [NumUnits-1:0] qp_evt_valid_o,
    input  logic          [NumUnits-1:0] qp_evt_ready_i,
    output qp_state_evt_t                qp_evt_o,

    // controller event on error
    output logic own_evt_valid_o,
    input  logic own_evt_ready_i,
    output evt_t own_evt_o,

    output logic err_dropped_o
);

  localparam int unsigned NumReqs = NumErrSrcs + 1;
  localparam int unsigned SwReq = NumErrSrcs;

  typedef enum logic [1:0] {
    Idle,
    Lookup,
    Broadcast,
    Post
  } phase_e;

  phase_e phase_q;
  phase_e phase_d;
  logic [NumErrSrcs-1:0] fifo_valid;
  logic [NumErrSrcs-1:0] fifo_pop;
  err_req_t [NumErrSrcs-1:0] fifo_head;
  logic [NumReqs-1:0] req;
  logic [NumReqs-1:0] gnt;
  err_req_t chosen;
  logic gnt_valid;
  logic take;
  logic [QpW-1:0] qp_q;
  qp_state_e target_q;
  err_code_e code_q;
  logic sw_q;
  logic [QpRows-1:0] row_valid_q;
  logic ram_re;
  logic [QpRowW-1:0] ram_raddr;
  logic ram_we;
  logic [QpRowW-1:0] ram_waddr;
  logic [AxilDataW-1:0] ram_wdata;
  logic [AxilDataW-1:0] ram_rdata;
  logic [AxilDataW-1:0] row_now;
  qp_state_e current;
  logic allowed;
  logic [NumUnits-1:0] acked_q;
  logic [NumUnits-1:0] acked_d;
  logic evt_all_ready;
  logic rd_pending_q;
  logic chk_pending_q;
  logic [QpSlotW-1:0] rd_slot_q;
  logic rd_row_valid_q;
  logic [AxilDataW-1:0] rd_row;
  logic [QpW-1:0] rd_qp;
  logic [NumQp-1:0] psn_written_q;
  logic psn_req;
  logic [QpW-1:0] psn_addr;
  qp_psn_t psn_rdata;
  logic psn_take_valid_q;
  qp_psn_t psn_q;
  logic psn_rd_pending_q;
  logic psn_rd_written_q;

  // error request queues
  for (genvar s = 0; s < NumErrSrcs; s++) begin : g_err
    // fill level not needed
    /* verilator lint_off PINCONNECTEMPTY */
    lug_fifo #(
        .Depth(2),
        .Width($bits(err_req_t))
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (1'b0),
        .push_valid_i(err_valid_i[s]),
        .push_ready_o(err_ready_o[s]),
        .push_data_i (err_i[s]),
        .pop_valid_o (fifo_valid[s]),
        .pop_ready_i (fifo_pop[s]),
        .pop_data_o  (fifo_head[s]),
        .count_o     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // round robin over the sources and software, after any state readback so
  // that a stream of dropped requests cannot starve it
  assign req = (phase_q == Idle && !state_rd_req_i && !chk_req_i && !psn_we_i && !psn_rd_req_i) ?
      {cmd_valid_i, fifo_valid} : '0;
  assign take = gnt_valid;

  // winner taken from the one-hot grant
  /* verilator lint_off PINCONNECTEMPTY */
  lug_rr_arb #(
      .N(NumReqs)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .advance_i  (take),
      .gnt_o      (gnt),
      .gnt_idx_o  (),
      .gnt_valid_o(gnt_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fifo_pop = gnt[NumErrSrcs-1:0];

  always_comb begin
    chosen = '{qp: cmd_i.qp, code: ErrNone};
    for (int s = 0; s < NumErrSrcs; s++) begin
      if (gnt[s]) begin
        chosen = fifo_head[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qp_q     <= '0;
      target_q <= QpReset;
      code_q   <= ErrNone;
    end else if (take) begin
      qp_q     <= chosen.qp;
      target_q <= gnt[SwReq] ? cmd_i.target : QpError;
      code_q   <= chosen.code;
    end
  end

  // state ram
  // sixteen states per 32-bit row put the large build on two 128x64
  // register-file macros instead of 8,192 flops, and a row whose valid bit is
  // clear reads as all reset, which replaces a clearing loop at reset
  assign ram_re = take || state_rd_gnt_o || chk_gnt_o;
  assign ram_raddr = take ? ram_row(chosen.qp) : ram_row(rd_qp);

  lug_ram_1r1w #(
      .Depth      (QpRows),
      .Width      (AxilDataW),
      .NoCollision(1'b1)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  function automatic logic [QpRowW-1:0] ram_row(input logic [QpW-1:0] qp);
    return QpRowW'(qp >> QpSlotW);
  endfunction

  assign row_now = row_valid_q[ram_row(qp_q)] ? ram_rdata : '0;
  assign current = qp_state_e'(row_now[2*qp_q[QpSlotW-1:0]+:2]);

  always_comb begin
    case (target_q)
      QpReady: allowed = current == QpReset;
      QpError: allowed = current == QpReady;
      QpReset: allowed = current == QpError;
      default: allowed = 1'b0;
    endcase
  end

  always_comb begin
    ram_wdata = row_now;
    ram_wdata[2*qp_q[QpSlotW-1:0]+:2] = target_q;
  end

  assign ram_we = phase_q == Lookup && allowed;
  assign ram_waddr = ram_row(qp_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
    end else if (ram_we) begin
      row_valid_q[ram_waddr] <= 1'b1;
    end
  end

  // transition, collecting each unit's ready once per event
  assign acked_d = acked_q | qp_evt_ready_i;
  assign evt_all_ready = &acked_d;

  always_comb begin
    phase_d = phase_q;
    case (phase_q)
      Idle: begin
        if (take) begin
          phase_d = Lookup;
        end
      end
      Lookup: begin
        phase_d = allowed ? Broadcast : Idle;
      end
      Broadcast: begin
        if (evt_all_ready) begin
          phase_d = (target_q == QpError) ? Post : Idle;
        end
      end
      default: begin
        if (own_evt_ready_i) begin
          phase_d = Idle;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= Idle;
      sw_q    <= 1'b0;
      acked_q <= '0;
    end else begin
      phase_q <= phase_d;
      acked_q <= (phase_q == Broadcast && !evt_all_ready) ? acked_d : '0;
      if (take) begin
        sw_q <= gnt[SwReq];
      end
    end
  end

  // each unit sees the event until it has taken it once
  assign qp_evt_valid_o = {NumUnits{phase_q == Broadcast}} & ~acked_q;
  assign qp_evt_o = '{
          qp: qp_q,
          state: target_q,
          code: (target_q == QpError) ? code_q : ErrNone,
          tx_psn: (target_q == QpReady) ? psn_q.tx : '0,
          rx_psn: (target_q == QpReady) ? psn_q.rx : '0
      };

  assign own_evt_valid_o = phase_q == Post;
  assign own_evt_o = '{code: EvtQpError, info: 12'(code_q), index: 16'(qp_q)};

  assign cmd_done_o = sw_q && ((phase_q == Lookup && !allowed) ||
                               (phase_q == Broadcast && evt_all_ready && target_q != QpError) ||
                               (phase_q == Post && own_evt_ready_i));
  assign cmd_refused_o = phase_q == Lookup && !allowed;
  assign err_dropped_o = !sw_q && phase_q == Lookup && !allowed;

  // readback and table check, never in the cycle of a write
  assign chk_gnt_o = chk_req_i && phase_q != Lookup;
  assign state_rd_gnt_o = state_rd_req_i && phase_q != Lookup && !chk_req_i;
  assign rd_qp = chk_req_i ? chk_qp_i : state_rd_qp_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q  <= 1'b0;
      chk_pending_q <= 1'b0;
    end else begin
      rd_pending_q  <= state_rd_gnt_o;
      chk_pending_q <= chk_gnt_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_rd_gnt_o || chk_gnt_o) begin
      rd_slot_q      <= rd_qp[QpSlotW-1:0];
      rd_row_valid_q <= row_valid_q[ram_row(rd_qp)];
    end
  end

  assign rd_row = rd_row_valid_q ? ram_rdata : '0;
  assign state_rd_valid_o = rd_pending_q;
  assign state_rd_o = qp_state_e'(rd_row[2*rd_slot_q+:2]);
  assign chk_valid_o = chk_pending_q;
  assign chk_state_o = state_rd_o;

  // starting psn ram
  // A table write takes the port ahead of everything, and a table read ahead
  // of a new request. The QP's PSNs are read with its state, and a QP whose
  // row was never written since reset starts at 0.
  assign psn_rd_gnt_o = psn_rd_req_i && !psn_we_i;
  assign psn_req = psn_we_i || psn_rd_gnt_o || take;
  assign psn_addr = psn_we_i ? psn_wqp_i : (take ? chosen.qp : psn_rd_qp_i);

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(qp_psn_t))
  ) u_psn (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (psn_req),
      .we_i   (psn_we_i),
      .addr_i (psn_addr),
      .wdata_i(psn_wdata_i),
      .rdata_o(psn_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psn_written_q <= '0;
    end else if (psn_we_i) begin
      psn_written_q[psn_wqp_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psn_take_valid_q <= 1'b0;
      psn_q            <= '0;
      psn_rd_pending_q <= 1'b0;
      psn_rd_written_q <= 1'b0;
    end else begin
      psn_rd_pending_q <= psn_rd_gnt_o;
      if (take) begin
        psn_take_valid_q <= psn_written_q[chosen.qp];
      end
      if (psn_rd_gnt_o) begin
        psn_rd_written_q <= psn_written_q[psn_rd_qp_i];
      end
      if (phase_q == Lookup) begin
        psn_q <= psn_take_valid_q ? psn_rdata : '0;
      end
    end
  end

  assign psn_rd_valid_o = psn_rd_pending_q;
  assign psn_rd_o = psn_rd_written_q ? psn_rdata : '0;

  `LUG_ASSERT(cmd_done_when_asked, cmd_done_o |-> cmd_valid_i)
  `LUG_ASSERT(cmd_held, cmd_valid_i && !cmd_done_o |=> cmd_valid_i && $stable(cmd_i))
  `LUG_ASSERT(cmd_target_known, cmd_valid_i |-> cmd_i.target inside {QpReset, QpReady, QpError})
  `LUG_ASSERT(evt_held, phase_q == Broadcast && !evt_all_ready |=> phase_q == Broadcast)
  `LUG_ASSERT(evt_stable, phase_q == Broadcast |=> phase_q != Broadcast || $stable(qp_evt_o))
  `LUG_ASSERT_HANDSHAKE(own_evt_hold, own_evt_valid_o, own_evt_ready_i, own_evt_o)
  `LUG_ASSERT(no_state_three, ram_we |-> target_q != qp_state_e'(2'd3))
  `LUG_ASSERT_ONEHOT0(one_grant, gnt)
  `LUG_ASSERT(one_reader, $countones({take, state_rd_gnt_o, chk_gnt_o}) <= 1)
  `LUG_ASSERT(chk_held, chk_req_i && !chk_gnt_o |=> chk_req_i && $stable(chk_qp_i))
  `LUG_ASSERT(one_psn_access, $countones({psn_we_i, psn_rd_gnt_o, take}) <= 1)
  `LUG_ASSERT(psn_wqp_in_range, psn_we_i |-> 32'(psn_wqp_i) < NumQp)
  `LUG_ASSERT(psn_rqp_in_range, psn_rd_req_i |-> 32'(psn_rd_qp_i) < NumQp)
  `LUG_ASSERT(psn_rd_held, psn_rd_req_i && !psn_rd_gnt_o |=> psn_rd_req_i && $stable(psn_rd_qp_i))
  `LUG_COVER(err_collide, $countones(err_valid_i & err_ready_o) > 1)
  `LUG_COVER(err_dropped, err_dropped_o)
  `LUG_COVER(sw_refused, cmd_done_o && cmd_refused_o)

endmodule
