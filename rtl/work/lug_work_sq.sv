`include "lug_assert.svh"

module lug_work_sq
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [NumQp-1:0] live_i,

    // doorbells
    input  logic   db_valid_i,
    output logic   db_ready_o,
    input  sq_db_t db_i,

    // qp control
    input  logic                 ctl_valid_i,
    output logic                 ctl_ready_o,
    input  sq_ctl_t              ctl_i,
    output logic                 ctl_done_o,
    output logic    [SqIdxW-1:0] ctl_remain_o,
    output logic    [ChunkW-1:0] ctl_count_o,
    output err_code_e            ctl_code_o,

    // configuration
    input  logic                  cfg_valid_i,
    output logic                  cfg_ready_o,
    input  logic                  cfg_write_i,
    input  logic    [    QpW-1:0] cfg_qp_i,
    input  logic    [SqBaseW-1:0] cfg_base_i,
    input  logic    [        3:0] cfg_log2_i,
    output logic                  cfg_done_o,
    output sq_row_t               cfg_row_o,
    output logic                  cfg_queued_o,

    // message credits
    input  logic [          1:0] credit_ret_i,
    output logic [MsgCountW-1:0] credit_o,

    // descriptor reads
    input  logic    [NumRdIds-1:0] rd_free_i,
    output logic                   rd_req_valid_o,
    output rd_req_t                rd_req_o,

    output logic db_drop_o
);

  localparam int unsigned RowW = $bits(sq_row_t);
  localparam int unsigned DbW = $bits(sq_db_t);
  localparam int unsigned FetchCountW = $clog2(NumQp + 1);
  localparam int unsigned CfgPatience = 8;

  typedef enum logic [2:0] {
    OpDoorbell  = 3'd0,
    OpFetch     = 3'd1,
    OpInit      = 3'd2,
    OpStop      = 3'd3,
    OpFlushInfo = 3'd4,
    OpFlushRead = 3'd5,
    OpCfgWrite  = 3'd6,
    OpCfgRead   = 3'd7
  } op_e;

  typedef struct packed {
    op_e               op;
    logic [QpW-1:0]    qp;
    logic [SqIdxW-1:0] value;
    logic [SqIdxW-1:0] remain;
    logic              first;
    cqe_status_e       status;
    err_code_e         code;
  } op_t;

  // doorbell skid
  logic db_valid;
  logic db_pop;
  sq_db_t db;
  logic [DbW-1:0] db_data;

  lug_skid #(
      .Width(DbW)
  ) u_db_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (db_valid_i),
      .in_ready_o (db_ready_o),
      .in_data_i  (db_i),
      .out_valid_o(db_valid),
      .out_ready_i(db_pop),
      .out_data_o (db_data)
  );

  assign db = sq_db_t'(db_data);

  // round robin of QPs with posted WQEs
  logic fetch_push;
  logic fetch_push_ready;
  logic [QpW-1:0] fetch_push_qp;
  logic fetch_pop_valid;
  logic fetch_pop;
  logic [QpW-1:0] fetch_head;
  logic [FetchCountW-1:0] fetch_count;
  logic [NumQp-1:0] queued_q;

  lug_fifo_ram #(
      .Depth(NumQp),
      .Width(QpW)
  ) u_fetch_ring (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(fetch_push),
      .push_ready_o(fetch_push_ready),
      .push_data_i (fetch_push_qp),
      .pop_valid_o (fetch_pop_valid),
      .pop_ready_i (fetch_pop),
      .pop_data_o  (fetch_head),
      .count_o     (fetch_count)
  );

  // operation select, one per cycle
  logic s1_valid_q;
  op_t s1_q;
  logic s2_valid_q;
  logic row_ok;
  logic cand_valid;
  logic db_live;
  logic fetch_want;
  logic datapath_want;
  logic cfg_go;
  logic cfg_urgent;
  logic [3:0] cfg_age_q;
  logic prefer_fetch_q;
  logic start;
  op_t start_op;
  logic [MsgCountW-1:0] credit_q;

  assign db_live = live_i[db.qp];
  assign fetch_want = fetch_pop_valid && credit_q != '0;
  assign datapath_want = db_valid || fetch_want;
  assign cfg_go = cfg_age_q == 4'(CfgPatience) || !datapath_want;

  // a request that has waited goes ahead even of the QP control, whose flush
  // can keep the pipeline busy for thousands of cycles
  assign cfg_urgent = cfg_valid_i && cfg_age_q == 4'(CfgPatience);
  assign ctl_ready_o = row_ok && !cfg_urgent;
  assign cfg_ready_o = row_ok && (cfg_urgent || (!ctl_valid_i && cfg_go));

  // a candidate that would read a full bank waits one cycle, and nothing
  // else starts in its place, so the choice never depends on the bank
  always_comb begin
    cand_valid = 1'b0;
    start_op = '0;
    db_pop = 1'b0;
    fetch_pop = 1'b0;
    db_drop_o = 1'b0;
    begin
      if (ctl_valid_i && !cfg_urgent) begin
        cand_valid = 1'b1;
        start_op.qp = ctl_i.qp;
        start_op.value = ctl_i.idx;
        start_op.remain = ctl_i.remain;
        start_op.first = ctl_i.first;
        start_op.status = ctl_i.status;
        start_op.code = ctl_i.code;
        case (ctl_i.op)
          SqCtlInit: start_op.op = OpInit;
          SqCtlStop: start_op.op = OpStop;
          SqCtlFlushInfo: start_op.op = OpFlushInfo;
          default: start_op.op = OpFlushRead;
        endcase
      end else if (cfg_valid_i && (cfg_urgent || cfg_go)) begin
        cand_valid  = 1'b1;
        start_op.op = cfg_write_i ? OpCfgWrite : OpCfgRead;
        start_op.qp = cfg_qp_i;
      end else if (db_valid && (!fetch_want || !prefer_fetch_q)) begin
        // a doorbell for a QP that is not ready is dropped here
        db_pop = row_ok || !db_live;
        db_drop_o = !db_live;
        cand_valid = db_live;
        start_op.op = OpDoorbell;
        start_op.qp = db.qp;
        start_op.value = db.producer;
      end else if (fetch_want) begin
        fetch_pop   = row_ok;
        cand_valid  = 1'b1;
        start_op.op = OpFetch;
        start_op.qp = fetch_head;
      end
    end
  end

  assign start = cand_valid && row_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_age_q <= '0;
      prefer_fetch_q <= 1'b0;
    end else begin
      if (!cfg_valid_i || cfg_ready_o) begin
        cfg_age_q <= '0;
      end else if (cfg_age_q != 4'(CfgPatience)) begin
        cfg_age_q <= cfg_age_q + 1'b1;
      end
      if (db_pop) begin
        prefer_fetch_q <= 1'b1;
      end else if (fetch_pop) begin
        prefer_fetch_q <= 1'b0;
      end
    end
  end

  logic [QpW-1:0] s2_qp_q;
  logic s2_issue_q;

  // context rows, read in stage 0 and written back from stage 1
  sq_row_t ram_wdata;
  logic [RowW-1:0] ram_rdata;
  sq_row_t row;
  logic s1_write;

  lug_work_rmw #(
      .Depth(NumQp),
      .Width(RowW)
  ) u_ctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_addr_i    (start_op.qp),
      .rd_ok_o      (row_ok),
      .rd_i         (start),
      .rdata_o      (ram_rdata),
      .wr_may_i     (s1_valid_q),
      .wr_may_addr_i(s1_q.qp),
      .wr_i         (s1_valid_q && s1_write),
      .wr_addr_i    (s1_q.qp),
      .wr_data_i    (ram_wdata)
  );

  assign row = sq_row_t'(ram_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      s1_q <= start_op;
    end
  end

  // stage 1: decide from the row
  logic [SqIdxW-1:0] avail;
  logic [ChunkW-1:0] chunk;
  logic [ChunkW-1:0] credit_cap;
  logic [ChunkW-1:0] fetch_take;
  logic slot_free;
  logic [SqIdxW-1:0] flush_pending;
  logic [SqIdxW:0] ring_size;
  logic [SqIdxW-1:0] slot;

  logic s1_issue;
  logic s1_requeue;
  logic s1_unqueue;
  logic [ChunkW-1:0] s1_count;
  logic [SqIdxW-1:0] s1_idx;
  logic [SqIdxW-1:0] s1_remain;
  sq_row_t s1_row;

  assign avail = row.producer - row.fetch;
  assign credit_cap = (credit_q >= MsgCountW'(MaxWqesPerRead)) ? ChunkW'(MaxWqesPerRead) :
      ChunkW'(credit_q);
  // the read issued in the cycle before may have taken the last tag of the ID
  assign slot_free = rd_free_i[s1_q.qp[DescIdW-1:0]] &&
      !(s2_issue_q && s2_qp_q[DescIdW-1:0] == s1_q.qp[DescIdW-1:0]);
  assign flush_pending = row.producer - s1_q.value;
  assign ring_size = (SqIdxW + 1)'(1) << row.log2;

  always_comb begin
    chunk = wqe_chunk(row.base[5:0], row.log2, row.fetch, avail);
    fetch_take = (credit_cap < chunk) ? credit_cap : chunk;
    s1_row = row;
    s1_write = 1'b1;
    s1_issue = 1'b0;
    s1_requeue = 1'b0;
    s1_unqueue = 1'b0;
    s1_count = '0;
    s1_idx = row.fetch;
    s1_remain = '0;
    case (s1_q.op)
      OpDoorbell: begin
        s1_row.producer = s1_q.value;
        s1_requeue = !queued_q[s1_q.qp] && !row.stop && s1_q.value != row.fetch;
      end
      OpFetch: begin
        if (!live_i[s1_q.qp] || row.stop || avail == '0) begin
          s1_unqueue = 1'b1;
          s1_write   = 1'b0;
        end else if (fetch_take == '0 || !slot_free) begin
          s1_requeue = 1'b1;
          s1_write   = 1'b0;
        end else begin
          s1_issue   = 1'b1;
          s1_count   = fetch_take;
          s1_requeue = avail != SqIdxW'(fetch_take);
          s1_unqueue = !s1_requeue;
        end
      end
      OpInit: begin
        s1_row.producer = '0;
        s1_row.fetch = '0;
        s1_row.stop = 1'b0;
        s1_row.code = ErrNone;
      end
      OpStop: begin
        s1_row.stop = 1'b1;
        s1_row.code = s1_q.code;
      end
      OpFlushInfo: begin
        s1_row.stop = 1'b1;
        s1_remain = ((SqIdxW + 1)'(flush_pending) > ring_size) ? SqIdxW'(ring_size) : flush_pending;
      end
      OpFlushRead: begin
        s1_write = 1'b0;
        s1_idx = s1_q.value;
        chunk = wqe_chunk(row.base[5:0], row.log2, s1_q.value, s1_q.remain);
        if (slot_free) begin
          s1_issue = 1'b1;
          s1_count = chunk;
        end
      end
      OpCfgWrite: begin
        s1_row.base = cfg_base_i;
        s1_row.log2 = cfg_log2_i;
      end
      default: begin
        s1_write = 1'b0;
      end
    endcase
  end

  assign slot = s1_idx & ring_mask(row.log2);

  // stage 2 registers
  sq_row_t s2_row_q;
  op_e s2_op_q;
  logic s2_first_q;
  cqe_status_e s2_status_q;
  logic [ChunkW-1:0] s2_count_q;
  logic [SqIdxW-1:0] s2_idx_q;
  logic [SqIdxW-1:0] s2_slot_q;
  logic [SqIdxW-1:0] s2_remain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_issue_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_issue_q <= s1_valid_q && s1_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_op_q <= s1_q.op;
      s2_first_q <= s1_q.first;
      s2_status_q <= s1_q.status;
      s2_qp_q <= s1_q.qp;
      s2_row_q <= s1_row;
      s2_count_q <= s1_count;
      s2_idx_q <= s1_idx;
      s2_slot_q <= slot;
      s2_remain_q <= s1_remain;
    end
  end

  // write back
  always_comb begin
    ram_wdata = s1_row;
    if (s1_q.op == OpFetch) begin
      ram_wdata.fetch = row.fetch + SqIdxW'(s1_count);
    end
  end

  // stage 2: issue

  assign rd_req_valid_o = s2_issue_q;
  assign rd_req_o.qp = s2_qp_q;
  assign rd_req_o.addr = {s2_row_q.base + SqBaseW'(s2_slot_q), 6'b0};
  assign rd_req_o.count = s2_count_q;
  assign rd_req_o.sq_idx = s2_idx_q;
  assign rd_req_o.flush = s2_op_q == OpFlushRead;
  assign rd_req_o.first = s2_first_q;
  assign rd_req_o.status = s2_status_q;

  assign fetch_push = s1_valid_q && s1_requeue;
  assign fetch_push_qp = s1_q.qp;

  assign ctl_done_o = s2_valid_q && s2_op_q inside {OpFlushInfo, OpFlushRead};
  assign ctl_remain_o = s2_remain_q;
  assign ctl_code_o = s2_row_q.code;
  assign ctl_count_o = s2_issue_q ? s2_count_q : '0;

  assign cfg_done_o = s2_valid_q && s2_op_q inside {OpCfgWrite, OpCfgRead};
  assign cfg_row_o = s2_row_q;
  assign cfg_queued_o = queued_q[s2_qp_q];

  // queued flags stay set while the QP is in the fetch ring, and change in
  // stage 1 so that the next operation sees them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else if (s1_valid_q) begin
      if (s1_requeue) begin
        queued_q[s1_q.qp] <= 1'b1;
      end else if (s1_unqueue) begin
        queued_q[s1_q.qp] <= 1'b0;
      end
    end
  end

  // message credits, reserved at issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= MsgCountW'(MsgEntries);
    end else begin
      credit_q <= credit_q + MsgCountW'(credit_ret_i) -
          ((s1_valid_q && s1_issue && s1_q.op == OpFetch) ? MsgCountW'(s1_count) : '0);
    end
  end

  assign credit_o = credit_q;

  `LUG_ASSERT(fetch_ring_has_room, !fetch_push || fetch_push_ready)
  `LUG_ASSERT(fetch_ring_in_range, 32'(fetch_count) <= NumQp)
  `LUG_ASSERT(credit_in_range, 32'(credit_q) <= MsgEntries)
  `LUG_ASSERT(issue_count_nonzero, !rd_req_valid_o || rd_req_o.count != '0)
  `LUG_ASSERT(fetch_within_credit,
              !(s1_valid_q && s1_issue && s1_q.op == OpFetch) || MsgCountW'(s1_count) <= credit_q)
  `LUG_COVER(
      fetch_behind_doorbell,
      s1_valid_q && s1_q.op == OpDoorbell && start && start_op.op == OpFetch && start_op.qp == s1_q.qp)
  `LUG_ASSERT_KNOWN(rd_req_known, rd_req_valid_o)

endmodule
