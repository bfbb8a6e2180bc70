`include "lug_assert.svh"

module lug_deliver_placed
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_deliver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic phase_i,

    // rows, shared with the pipeline's S0
    input  logic                 pl_req_i,
    input  logic                 pl_we_i,
    input  logic       [QpW-1:0] pl_qp_i,
    input  dl_placed_t           pl_wdata_i,
    input  logic                 ring_we_i,
    input  dl_ring_t             ring_wdata_i,
    output dl_placed_t           pl_rdata_o,

    // row writes of the passes
    output logic                 pass_we_o,
    output logic       [QpW-1:0] pass_qp_o,
    output dl_placed_t           pass_row_o,

    input  logic                   rec_we_i,
    input  logic     [ImmRecW-1:0] rec_addr_i,
    input  dl_rec_t                rec_data_i,
    input  logic                   walk_i,
    input  dl_ring_t               walk_ring_i,
    output logic                   walk_busy_o,

    // cumulative-ack marks
    input  logic     mark_valid_i,
    input  dl_mark_t mark_i,
    output logic     mark_room_o,

    // write responses, with the burst that each one answers
    input  logic            bvalid_i,
    input  logic      [1:0] bresp_i,
    output logic            bready_o,
    input  logic            burst_valid_i,
    input  dl_burst_t       burst_i,
    output logic            burst_pop_o,

    output logic      resp_cpl_valid_o,
    input  logic      resp_cpl_ready_i,
    output resp_cpl_t resp_cpl_o,

    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_req_t err_o,

    output logic     arr_valid_o,
    input  logic     arr_ready_i,
    output arrival_t arr_o,

    output logic [UnitCounters-1:0] unit_inc_o
);

  localparam int unsigned ArrDepth = 4;
  localparam int unsigned MarkInFlight = 3;

  typedef struct packed {
    logic            fail;
    logic [QpW-1:0]  qp;
    logic [PsnW-1:0] target;
    logic [MarkNumW-1:0] number;
    dl_burst_t       burst;
  } pass_t;

  // marks, with a window of the two oldest
  logic mark_push_ready;
  logic fifo_valid;
  dl_mark_t fifo_head;
  logic fifo_pop;
  logic [$clog2(WriteSeqDepth+1)-1:0] mark_count;

  lug_fifo_ram #(
      .Depth(WriteSeqDepth),
      .Width($bits(dl_mark_t))
  ) u_marks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(mark_valid_i && mark_push_ready),
      .push_ready_o(mark_push_ready),
      .push_data_i (mark_i),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_head),
      .count_o     (mark_count)
  );

  assign mark_room_o = 32'(mark_count) + MarkInFlight < WriteSeqDepth;

  dl_mark_t [1:0] win_q;
  logic [1:0] win_valid_q;
  logic [1:0] win_fly_q;
  logic [SeqW-1:0] b_count_q;

  // write responses; an error waits for its pass
  logic err_pend_q;
  dl_burst_t err_burst_q;
  logic fail_fly_q;
  logic b_take;

  assign bready_o = !err_pend_q && burst_valid_i;
  assign b_take = bvalid_i && bready_o;
  assign burst_pop_o = b_take;

  // pass start, on even cycles the pipeline leaves free
  logic main_uses;
  logic cpl_busy;
  logic arr_room;
  logic start_fail;
  logic start_seq;
  logic seq_slot;
  pass_t start_pass;
  logic [$clog2(ArrDepth+1)-1:0] arr_count;
  logic p1_valid_q;
  pass_t p1_q;
  logic p2_valid_q;
  pass_t p2_q;
  logic p3_valid_q;
  // the target and number are spent by P3
  /* verilator lint_off UNUSEDSIGNAL */
  pass_t p3_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign main_uses = pl_req_i || ring_we_i;
  assign arr_room = 32'(arr_count) + 2 <= ArrDepth;
  assign seq_slot = win_fly_q[0];
  assign start_fail = !phase_i && !main_uses && arr_room && err_pend_q && !fail_fly_q &&
      !err_valid_o;
  assign start_seq = !phase_i && !main_uses && arr_room && !start_fail && !cpl_busy &&
      win_valid_q[seq_slot] && !win_fly_q[seq_slot] &&
      seq_reached(
      b_count_q, win_q[seq_slot].seq
  );

  always_comb begin
    start_pass = '0;
    start_pass.fail = start_fail;
    if (start_fail) begin
      start_pass.qp = err_burst_q.qp;
      start_pass.burst = err_burst_q;
      start_pass.number = err_burst_q.mark_number;
    end else begin
      start_pass.qp = win_q[seq_slot].qp;
      start_pass.target = win_q[seq_slot].cum_ack;
      start_pass.number = win_q[seq_slot].number;
    end
  end

  // rows
  logic row_req;
  logic row_we;
  logic [QpW-1:0] row_addr;
  dl_placed_t row_wdata;
  dl_placed_t row_rdata;
  dl_ring_t ring_rdata;
  logic p3_we_q;
  dl_placed_t p3_row_q;

  always_comb begin
    row_req = 1'b0;
    row_we = 1'b0;
    row_addr = p3_q.qp;
    row_wdata = p3_row_q;
    if (pl_req_i) begin
      row_req = 1'b1;
      row_we = pl_we_i;
      row_addr = pl_qp_i;
      row_wdata = pl_wdata_i;
    end else if (start_fail || start_seq) begin
      row_req  = 1'b1;
      row_addr = start_pass.qp;
    end else if (p3_valid_q && p3_we_q) begin
      row_req = 1'b1;
      row_we  = 1'b1;
    end
  end

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(dl_placed_t))
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (row_req),
      .we_i   (row_we),
      .addr_i (row_addr),
      .wdata_i(row_wdata),
      .rdata_o(row_rdata)
  );

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(dl_ring_t))
  ) u_rings (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ring_we_i || start_fail || start_seq),
      .we_i   (ring_we_i),
      .addr_i (ring_we_i ? pl_qp_i : start_pass.qp),
      .wdata_i(ring_wdata_i),
      .rdata_o(ring_rdata)
  );

  assign pl_rdata_o = row_rdata;
  assign pass_we_o  = p3_valid_q && p3_we_q;
  assign pass_qp_o  = p3_q.qp;
  assign pass_row_o = p3_row_q;

  // records and their valid bits
  logic [ImmWords-1:0][63:0] rec_valid_q;
  logic rec_re;
  logic [ImmRecW-1:0] rec_raddr;
  dl_rec_t rec_rdata;
  logic rec_clear;
  logic [ImmRecW-1:0] rec_clear_addr;

  lug_ram_sp #(
      .Depth(ImmRecords),
      .Width($bits(dl_rec_t))
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rec_we_i || rec_re),
      .we_i   (rec_we_i),
      .addr_i (rec_we_i ? rec_addr_i : rec_raddr),
      .wdata_i(rec_data_i),
      .rdata_o(rec_rdata)
  );

  // walk over the valid bits of a ring whose QP returns to reset
  logic walk_q;
  logic [ImmWordW-1:0] walk_word_q;
  dl_ring_t walk_ring_q;

  assign walk_busy_o = walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      walk_word_q <= '0;
    end else if (walk_i) begin
      walk_q <= 1'b1;
      walk_word_q <= '0;
    end else if (walk_q) begin
      walk_q <= 32'(walk_word_q) != ImmWords - 1;
      walk_word_q <= walk_word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_i) begin
      walk_ring_q <= walk_ring_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
    end else begin
      if (walk_q) begin
        for (int unsigned j = 0; j < 64; j++) begin
          logic [ImmRecW-1:0] index;
          logic [ImmRecW-1:0] offset;
          index  = ImmRecW'(32'(walk_word_q) * 64 + j);
          offset = index - ImmRecW'(walk_ring_q.base);
          if (32'(walk_word_q) * 64 + j < ImmRecords && (32'(offset) >> walk_ring_q.log2) == 0) begin
            rec_valid_q[walk_word_q][j] <= 1'b0;
          end
        end
      end
      if (rec_clear) begin
        rec_valid_q[rec_clear_addr/64][rec_clear_addr%64] <= 1'b0;
      end
      if (rec_we_i) begin
        rec_valid_q[rec_addr_i/64][rec_addr_i%64] <= 1'b1;
      end
    end
  end

  // P1: forwarded row, record read
  logic kill_q;
  dl_placed_t p1_row;
  dl_placed_t p2_row_q;
  logic [ImmRecW-1:0] p2_slot_q;
  logic p1_live;

  always_comb begin
    p1_row = row_rdata;
    if (p3_valid_q && p3_we_q && p3_q.qp == p1_q.qp) begin
      p1_row = p3_row_q;
    end
  end

  assign p1_live = p1_valid_q && !kill_q;
  assign rec_re = p1_live && !p1_q.fail;
  assign rec_raddr = ImmRecW'(ring_rdata.base + (p1_row.next_msn & (imm_limit(
      ring_rdata.log2
  ) - 1'b1)));

  // P2: decide
  logic cancel;
  logic rec_hit;
  logic stale;
  logic done;
  logic cpl;
  logic fail_hit;
  logic p2_live;
  dl_placed_t p2_row;
  logic p2_we;

  assign p2_live = p2_valid_q;
  assign cancel = pl_req_i && pl_we_i && pl_qp_i == p2_q.qp;
  // marks of a QP come in number order, so the floor is the number of its next live mark
  assign stale = p2_row_q.failed || p2_q.number != p2_row_q.mark_floor;
  assign rec_hit = rec_valid_q[p2_slot_q/64][p2_slot_q%64] && rec_rdata.qp == p2_q.qp &&
      rec_rdata.msn == p2_row_q.next_msn && psn_lt(
      rec_rdata.last_psn, p2_q.target
  );
  assign fail_hit = !p2_row_q.failed && mark_reached(p2_q.number, p2_row_q.mark_floor);
  assign cpl = p2_live && !cancel && !p2_q.fail && !stale && rec_hit;
  assign done = p2_live && !cancel && !cpl;
  assign rec_clear = cpl;
  assign rec_clear_addr = p2_slot_q;

  always_comb begin
    p2_row = p2_row_q;
    p2_we  = 1'b0;
    if (p2_q.fail) begin
      if (fail_hit) begin
        p2_row.failed = 1'b1;
        p2_we = 1'b1;
      end
    end else if (!stale) begin
      if (rec_hit) begin
        p2_row.placed = psn_max(p2_row_q.placed, rec_rdata.last_psn);
        p2_row.next_msn = p2_row_q.next_msn + 1'b1;
        p2_we = 1'b1;
      end else begin
        p2_row.placed = psn_max(p2_row_q.placed, p2_q.target);
        p2_row.mark_floor = p2_q.number + 1'b1;
        p2_we = 1'b1;
      end
    end
  end

  // pass pipeline
  logic p3_cpl_q;
  logic p3_fail_hit_q;
  logic p3_moved_q;
  /* verilator lint_off UNUSEDSIGNAL */
  dl_rec_t p3_rec_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      kill_q <= 1'b0;
      p3_we_q <= 1'b0;
    end else begin
      p1_valid_q <= start_fail || start_seq;
      p2_valid_q <= p1_live;
      p3_valid_q <= p2_live && !cancel;
      kill_q <= p2_live && !done;
      p3_we_q <= p2_live && !cancel && p2_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_fail || start_seq) begin
      p1_q <= start_pass;
    end
    p2_q <= p1_q;
    p2_row_q <= p1_row;
    p2_slot_q <= rec_raddr;
    p3_q <= p2_q;
    p3_row_q <= p2_row;
    p3_cpl_q <= cpl;
    p3_fail_hit_q <= p2_q.fail && fail_hit;
    p3_moved_q <= p2_row.placed != p2_row_q.placed;
    p3_rec_q <= rec_rdata;
  end

  // window of marks and response counts; the window refills from the
  // registered state, so a popped entry is replaced one cycle later
  logic [1:0] fly_set;
  logic [1:0] fly_clear;
  logic win_pop;
  logic fill_high;

  assign win_pop   = done && !p2_q.fail;
  assign fifo_pop  = fifo_valid && !win_valid_q[1];
  assign fill_high = win_pop ? win_valid_q[1] : win_valid_q[0];

  always_comb begin
    fly_set   = '0;
    fly_clear = '0;
    if (start_seq) begin
      fly_set[seq_slot] = 1'b1;
    end
    // A pass that hands out a completion keeps its mark and stops the pass
    // behind it, so no later mark moves the placed-through PSN past a
    // WriteIMM before the work engine has taken its completion.
    if (p2_live && !done) begin
      fly_clear = 2'b11;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= '0;
      win_fly_q   <= '0;
      b_count_q   <= '0;
      err_pend_q  <= 1'b0;
      fail_fly_q  <= 1'b0;
    end else begin
      logic [1:0] valid_next;
      logic [1:0] fly_next;
      valid_next = win_valid_q;
      fly_next   = (win_fly_q | fly_set) & ~fly_clear;
      if (win_pop) begin
        valid_next = {1'b0, win_valid_q[1]};
        fly_next   = {1'b0, fly_next[1]};
      end
      if (fifo_pop) begin
        valid_next[fill_high] = 1'b1;
        fly_next[fill_high]   = 1'b0;
      end
      win_valid_q <= valid_next;
      win_fly_q   <= fly_next;

      b_count_q   <= b_count_q + SeqW'(b_take && bresp_i == 2'b00) + SeqW'(done && p2_q.fail);
      if (b_take && bresp_i != 2'b00) begin
        err_pend_q <= 1'b1;
      end else if (done && p2_q.fail) begin
        err_pend_q <= 1'b0;
      end
      // a fail pass ends in P2, or in P1 when the pass ahead stops it
      if (start_fail) begin
        fail_fly_q <= 1'b1;
      end else if ((p2_live && p2_q.fail) || (p1_valid_q && kill_q && p1_q.fail)) begin
        fail_fly_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_pop) begin
      win_q[0] <= win_q[1];
    end
    if (fifo_pop) begin
      win_q[fill_high] <= fifo_head;
    end
    if (b_take && bresp_i != 2'b00) begin
      err_burst_q <= burst_i;
    end
  end

  // completion, error request and arrivals
  logic cpl_valid_q;
  resp_cpl_t cpl_q;
  logic err_valid_q;
  err_req_t err_q;
  logic arr_push;
  logic arr_push_ready;
  arrival_t arr_push_data;

  assign cpl_busy = cpl_valid_q || (p3_valid_q && p3_cpl_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      if (p3_valid_q && p3_cpl_q) begin
        cpl_valid_q <= 1'b1;
      end else if (resp_cpl_ready_i) begin
        cpl_valid_q <= 1'b0;
      end
      if (p3_valid_q && p3_fail_hit_q) begin
        err_valid_q <= 1'b1;
      end else if (err_ready_i) begin
        err_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_valid_q && p3_cpl_q) begin
      cpl_q <= '{
          qp: p3_q.qp,
          imm_msn: p3_rec_q.msn,
          imm_data: p3_rec_q.imm_data,
          byte_len: p3_rec_q.byte_len,
          status: CqeStatusOk
      };
    end
    if (p3_valid_q && p3_fail_hit_q) begin
      err_q <= '{qp: p3_q.qp, code: ErrPlacement};
    end
  end

  assign resp_cpl_valid_o = cpl_valid_q;
  assign resp_cpl_o = cpl_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  always_comb begin
    arr_push_data = '0;
    arr_push_data.qp = p3_q.qp;
    if (p3_q.fail) begin
      arr_push_data.kind = ArrNack;
      arr_push_data.reason = NackRemoteErr;
      arr_push_data.psn = p3_q.burst.psn;
      arr_push_data.attempt = p3_q.burst.attempt;
      arr_push_data.ev = p3_q.burst.ev;
      arr_push_data.plane = p3_q.burst.plane;
    end else begin
      arr_push_data.kind = ArrPlaced;
      arr_push_data.psn  = p3_row_q.placed;
    end
  end

  assign arr_push = p3_valid_q && (p3_q.fail ? p3_fail_hit_q : p3_moved_q);

  lug_fifo #(
      .Depth(ArrDepth),
      .Width($bits(arrival_t))
  ) u_arrivals (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(arr_push && arr_push_ready),
      .push_ready_o(arr_push_ready),
      .push_data_i (arr_push_data),
      .pop_valid_o (arr_valid_o),
      .pop_ready_i (arr_ready_i),
      .pop_data_o  (arr_o),
      .count_o     (arr_count)
  );

  always_comb begin
    unit_inc_o = '0;
    unit_inc_o[UstWriteErr] = b_take && bresp_i != 2'b00;
    unit_inc_o[UstCompletions] = resp_cpl_valid_o && resp_cpl_ready_i;
  end

  `LUG_ASSERT_KNOWN(control_known, {pl_req_i, ring_we_i, rec_we_i, mark_valid_i, bvalid_i,
                                    resp_cpl_ready_i, err_ready_i, arr_ready_i})
  `LUG_ASSERT(main_on_even, !(pl_req_i || ring_we_i || rec_we_i) || !phase_i)
  `LUG_ASSERT(mark_accepted, !mark_valid_i || mark_push_ready)
  `LUG_ASSERT(response_has_burst, !bvalid_i || err_pend_q || burst_valid_i)
  `LUG_ASSERT(record_read_on_odd, !rec_re || phase_i)
  `LUG_ASSERT(write_on_odd, !(p3_valid_q && p3_we_q) || phase_i)
  `LUG_ASSERT(arrival_room, !arr_push || arr_push_ready)
  `LUG_ASSERT(mark_not_ahead, !(p2_live && !p2_q.fail && !p2_row_q.failed) ||
              !mark_reached(p2_q.number, p2_row_q.mark_floor + 1'b1))
  `LUG_ASSERT(window_packed, !win_valid_q[1] || win_valid_q[0])
  `LUG_ASSERT(fly_only_valid, (win_fly_q & ~win_valid_q) == '0)
  `LUG_ASSERT(one_fail_pass, !(start_fail && fail_fly_q))
  `LUG_ASSERT(fail_pass_tracked, !fail_fly_q || p1_valid_q || p2_valid_q || p3_valid_q || $past
              (start_fail))
  `LUG_ASSERT_HANDSHAKE(cpl_hold, resp_cpl_valid_o, resp_cpl_ready_i, resp_cpl_o)
  `LUG_ASSERT_HANDSHAKE(err_hold, err_valid_o, err_ready_i, err_o)

endmodule
