`include "lug_assert.svh"

module lug_work_list
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [NumQp-1:0] live_i,

    // requests in SQ order
    input  logic      link_valid_i,
    output logic      link_ready_o,
    input  link_req_t link_i,

    // committed messages and placed-through PSNs
    input  logic        done_valid_i,
    output logic        done_ready_o,
    // completion needs only the message and its last PSN
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_done_t   done_i,
    input  logic        placed_valid_i,
    output logic        placed_ready_o,
    input  placed_evt_t placed_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // qp control
    input  logic                      ctl_valid_i,
    output logic                      ctl_ready_o,
    input  list_ctl_t                 ctl_i,
    output logic                      ctl_done_o,
    output logic      [     MsgW-1:0] ctl_next_o,
    output logic                      start_done_o,
    output logic                      start_flushed_o,
    output logic      [     MsgW-1:0] start_head_o,
    output logic      [MsgCountW-1:0] start_linked_o,
    output logic      [   SqIdxW-1:0] start_cpl_idx_o,

    // completion walks still due for a QP
    input  logic [QpW-1:0] walk_qp_i,
    output logic           walk_busy_o,

    // configuration reads
    input  logic                cfg_valid_i,
    output logic                cfg_ready_o,
    input  logic      [QpW-1:0] cfg_qp_i,
    output logic                cfg_done_o,
    output list_row_t           cfg_row_o,

    // message store
    output logic                 body_we_o,
    output logic      [MsgW-1:0] body_addr_o,
    output msg_body_t            body_wdata_o,
    output logic                 link_req_o,
    output logic                 link_we_o,
    output logic      [MsgW-1:0] link_addr_o,
    output logic      [MsgW-1:0] link_wdata_o,
    input  logic      [MsgW-1:0] link_rdata_i,
    output logic                 tail_we_o,
    output logic      [ QpW-1:0] tail_qp_o,
    output logic                 tail_epoch_o,
    output logic      [MsgW-1:0] tail_wdata_o,
    output logic                 free_o,
    output logic      [MsgW-1:0] free_msg_o,
    output logic                 alloc_o,
    input  logic                 alloc_valid_i,
    input  logic      [MsgW-1:0] alloc_msg_i,

    // scheduler
    output logic                work_evt_valid_o,
    input  logic                work_evt_ready_i,
    output work_evt_t           work_evt_o,
    output logic                imm_cpl_valid_o,
    input  logic                imm_cpl_ready_i,
    output logic      [QpW-1:0] imm_cpl_qp_o,

    // requester completions
    output logic    job_valid_o,
    input  logic    job_ready_i,
    output cq_job_t job_o,

    output logic credit_ret_o
);

  localparam int unsigned RowW = $bits(list_row_t);
  localparam int unsigned SideW = $bits(msg_side_t);
  localparam int unsigned EvtW = $bits(work_evt_t);
  localparam int unsigned JobW = $bits(cq_job_t);
  localparam int unsigned WalkW = QpW + MsgW;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned RetireDepth = 4;
  localparam int unsigned RetirePtrW = $clog2(RetireDepth);
  localparam int unsigned RetireCountW = $clog2(RetireDepth + 1);
  localparam int unsigned CloseMargin = 4;
  localparam int unsigned WalkDepth = 8;
  localparam int unsigned WalkCountW = $clog2(WalkDepth + 1);
  localparam int unsigned WalkPtrW = $clog2(WalkDepth);
  localparam int unsigned CfgPatience = 8;

  typedef enum logic [2:0] {
    OpInit    = 3'd0,
    OpLink    = 3'd1,
    OpDone    = 3'd2,
    OpPlaced  = 3'd3,
    OpStep    = 3'd4,
    OpFree    = 3'd5,
    OpCfgRead = 3'd6
  } op_e;

  // sources in round robin
  localparam int unsigned SrcLink = 0;
  localparam int unsigned SrcDone = 1;
  localparam int unsigned SrcPlaced = 2;
  localparam int unsigned SrcStep = 3;

  // phase 1 registers
  op_e p1_op_q;
  logic [QpW-1:0] p1_qp_q;
  logic [MsgW-1:0] p1_msg_q;
  // the QP of a list request travels in p1_qp_q
  /* verilator lint_off UNUSEDSIGNAL */
  link_req_t p1_link_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PsnW-1:0] p1_psn_q;

  // output FIFOs
  logic evt_push;
  work_evt_t evt_push_data;
  logic [EvtW-1:0] evt_pop_data;
  logic [OutCountW-1:0] evt_count;
  logic evt_push_ready;
  logic imm_push;
  logic [OutCountW-1:0] imm_count;
  logic imm_push_ready;
  logic job_push;
  cq_job_t job_push_data;
  logic [JobW-1:0] job_pop_data;
  logic [OutCountW-1:0] job_count;
  logic job_push_ready;
  logic walk_push;
  logic [WalkW-1:0] walk_push_data;
  logic walk_push_ready;
  logic walk_valid;
  logic walk_pop;
  logic [WalkW-1:0] walk_data;
  logic [WalkCountW-1:0] walk_count;
  logic [QpW-1:0] walk_qp;
  logic [MsgW-1:0] walk_msg;

  // gate events, searched for close events that messages wait on
  work_evt_t evt_q[OutDepth];
  logic [OutPtrW-1:0] evt_wr_q;
  logic [OutPtrW-1:0] evt_rd_q;
  logic [OutCountW-1:0] evt_count_q;
  logic evt_pop;

  assign evt_count = evt_count_q;
  assign evt_push_ready = 32'(evt_count_q) < OutDepth;
  assign work_evt_valid_o = evt_count_q != '0;
  assign evt_pop_data = evt_q[evt_rd_q];
  assign evt_pop = work_evt_valid_o && work_evt_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_wr_q <= '0;
      evt_rd_q <= '0;
      evt_count_q <= '0;
    end else begin
      evt_wr_q <= evt_wr_q + OutPtrW'(evt_push);
      evt_rd_q <= evt_rd_q + OutPtrW'(evt_pop);
      evt_count_q <= evt_count_q + OutCountW'(evt_push) - OutCountW'(evt_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_push) begin
      evt_q[evt_wr_q] <= evt_push_data;
    end
  end

  assign work_evt_o = work_evt_t'(evt_pop_data);

  lug_fifo #(
      .Depth(OutDepth),
      .Width(QpW)
  ) u_imm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(imm_push),
      .push_ready_o(imm_push_ready),
      .push_data_i (p1_qp_q),
      .pop_valid_o (imm_cpl_valid_o),
      .pop_ready_i (imm_cpl_ready_i),
      .pop_data_o  (imm_cpl_qp_o),
      .count_o     (imm_count)
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width(JobW)
  ) u_job (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(job_push),
      .push_ready_o(job_push_ready),
      .push_data_i (job_push_data),
      .pop_valid_o (job_valid_o),
      .pop_ready_i (job_ready_i),
      .pop_data_o  (job_pop_data),
      .count_o     (job_count)
  );

  assign job_o = cq_job_t'(job_pop_data);

  // walks waiting for a completion step, one message each; searched by QP so
  // that a flush waits for the completions already due
  logic [WalkW-1:0] walk_q[WalkDepth];
  logic [WalkPtrW-1:0] walk_wr_q;
  logic [WalkPtrW-1:0] walk_rd_q;
  logic [WalkCountW-1:0] walk_count_q;

  assign walk_valid = walk_count_q != '0;
  assign walk_data = walk_q[walk_rd_q];
  assign walk_count = walk_count_q;
  assign walk_push_ready = 32'(walk_count_q) < WalkDepth || walk_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wr_q <= '0;
      walk_rd_q <= '0;
      walk_count_q <= '0;
    end else begin
      walk_wr_q <= walk_wr_q + WalkPtrW'(walk_push);
      walk_rd_q <= walk_rd_q + WalkPtrW'(walk_pop);
      walk_count_q <= walk_count_q + WalkCountW'(walk_push) - WalkCountW'(walk_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_push) begin
      walk_q[walk_wr_q] <= walk_push_data;
    end
  end

  assign {walk_qp, walk_msg} = walk_data;

  // admission: an operation starts only when every FIFO it may push has room,
  // and only one operation is in flight, so the counts are exact
  logic evt_room;
  logic imm_room;
  logic job_room;
  logic walk_room;
  logic retire_room;
  logic [3:0] src_want;
  // the grant index is used, not the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] src_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] src_idx;
  logic src_any;
  logic p1_valid_q;
  logic idle;
  logic cfg_go;
  logic cfg_urgent;
  logic [3:0] cfg_age_q;

  assign evt_room  = 32'(evt_count) < OutDepth;
  assign imm_room  = 32'(imm_count) < OutDepth;
  assign job_room  = 32'(job_count) < OutDepth;
  assign walk_room = 32'(walk_count) < WalkDepth;

  always_comb begin
    src_want = '0;
    case (link_i.kind)
      LinkHalt:  src_want[SrcLink] = link_valid_i;
      LinkFlush: src_want[SrcLink] = link_valid_i && evt_room && job_room;
      default:   src_want[SrcLink] = link_valid_i && evt_room;
    endcase
    src_want[SrcDone]   = done_valid_i && evt_room && walk_room;
    src_want[SrcPlaced] = placed_valid_i && walk_room;
    src_want[SrcStep]   = walk_valid && job_room && imm_room && retire_room;
  end

  assign idle   = !p1_valid_q;
  assign cfg_go = cfg_age_q == 4'(CfgPatience) || src_want == '0;

  logic start;
  logic rr_advance;
  op_e start_op;
  logic [QpW-1:0] start_qp;
  logic [MsgW-1:0] start_msg;

  lug_rr_arb #(
      .N(4)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_want),
      .advance_i  (rr_advance),
      .gnt_o      (src_grant),
      .gnt_idx_o  (src_idx),
      .gnt_valid_o(src_any)
  );

  // a request that has waited goes ahead even of the QP control, whose free
  // walk can keep the pipeline busy for thousands of cycles
  assign cfg_urgent  = cfg_valid_i && cfg_age_q == 4'(CfgPatience);
  assign ctl_ready_o = idle && !cfg_urgent;
  assign cfg_ready_o = idle && (cfg_urgent || (!ctl_valid_i && cfg_go));

  always_comb begin
    start = 1'b0;
    start_op = OpInit;
    start_qp = '0;
    start_msg = '0;
    rr_advance = 1'b0;
    link_ready_o = 1'b0;
    done_ready_o = 1'b0;
    placed_ready_o = 1'b0;
    walk_pop = 1'b0;
    if (idle) begin
      if (ctl_valid_i && !cfg_urgent) begin
        start = 1'b1;
        start_op = (ctl_i.op == ListCtlInit) ? OpInit : OpFree;
        start_qp = ctl_i.qp;
        start_msg = ctl_i.msg;
      end else if (cfg_valid_i && (cfg_urgent || cfg_go)) begin
        start = 1'b1;
        start_op = OpCfgRead;
        start_qp = cfg_qp_i;
      end else if (src_any) begin
        start = 1'b1;
        rr_advance = 1'b1;
        case (src_idx)
          2'(SrcLink): begin
            start_op = OpLink;
            start_qp = link_i.qp;
            link_ready_o = 1'b1;
          end
          2'(SrcDone): begin
            start_op = OpDone;
            start_qp = done_i.qp;
            start_msg = done_i.msg;
            done_ready_o = 1'b1;
          end
          2'(SrcPlaced): begin
            start_op = OpPlaced;
            start_qp = placed_i.qp;
            placed_ready_o = 1'b1;
          end
          default: begin
            start_op  = OpStep;
            start_qp  = walk_qp;
            start_msg = walk_msg;
            walk_pop  = 1'b1;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_age_q <= '0;
    end else if (!cfg_valid_i || cfg_ready_o) begin
      cfg_age_q <= '0;
    end else if (cfg_age_q != 4'(CfgPatience)) begin
      cfg_age_q <= cfg_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      p1_op_q   <= start_op;
      p1_qp_q   <= start_qp;
      p1_msg_q  <= start_msg;
      p1_link_q <= link_i;
      p1_psn_q  <= (start_op == OpPlaced) ? placed_i.placed_psn : done_i.last_psn;
    end
  end

  // per-QP row, read in phase 0 and written in phase 1
  logic row_write;
  list_row_t row;
  list_row_t new_row;
  logic [RowW-1:0] row_rdata;

  lug_ram_sp #(
      .Depth(NumQp),
      .Width(RowW)
  ) u_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (start || (p1_valid_q && row_write)),
      .we_i   (p1_valid_q),
      .addr_i (p1_valid_q ? p1_qp_q : start_qp),
      .wdata_i(new_row),
      .rdata_o(row_rdata)
  );

  assign row = list_row_t'(row_rdata);

  // completion fields per message, read by a step in phase 0
  logic side_write;
  logic psn_write;
  logic step_start;
  logic [SideW-1:0] side_rdata;
  logic [PsnW-1:0] psn_rdata;
  msg_side_t side;
  logic [MsgW-1:0] new_msg;

  assign step_start = start && start_op == OpStep;

  lug_ram_sp #(
      .Depth(MsgEntries),
      .Width(SideW)
  ) u_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (step_start || side_write),
      .we_i   (side_write),
      .addr_i (side_write ? new_msg : start_msg),
      .wdata_i(p1_link_q.side),
      .rdata_o(side_rdata)
  );

  lug_ram_sp #(
      .Depth(MsgEntries),
      .Width(PsnW)
  ) u_psn (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (step_start || psn_write),
      .we_i   (psn_write),
      .addr_i (psn_write ? p1_msg_q : start_msg),
      .wdata_i(p1_psn_q),
      .rdata_o(psn_rdata)
  );

  assign side = msg_side_t'(side_rdata);

  // phase 1
  logic active;
  logic fresh_link;
  logic link_append;
  logic free_msg;
  logic free_held;
  logic retire_push;
  logic credit_drop;
  logic step_ok;

  assign active  = live_i[p1_qp_q] && !row.flushed;
  assign new_msg = alloc_msg_i;

  always_comb begin
    new_row = row;
    row_write = 1'b0;
    fresh_link = 1'b0;
    link_append = 1'b0;
    side_write = 1'b0;
    psn_write = 1'b0;
    free_msg = 1'b0;
    free_held = 1'b0;
    retire_push = 1'b0;
    step_ok = 1'b0;
    evt_push = 1'b0;
    evt_push_data = '{qp: p1_qp_q, open: 1'b0, head: '0};
    job_push = 1'b0;
    job_push_data = '0;
    job_push_data.qp = p1_qp_q;
    imm_push = 1'b0;
    walk_push = 1'b0;
    walk_push_data = {p1_qp_q, row.head};
    start_done_o = 1'b0;
    ctl_done_o = 1'b0;
    cfg_done_o = 1'b0;
    credit_drop = 1'b0;
    if (p1_valid_q) begin
      case (p1_op_q)
        OpInit: begin
          new_row   = '0;
          row_write = 1'b1;
        end
        OpLink: begin
          case (p1_link_q.kind)
            LinkWqe: begin
              // a QP that is halted or flushed drops later WQEs and returns the credit
              if (active && !row.halt) begin
                fresh_link = 1'b1;
                side_write = 1'b1;
                row_write = 1'b1;
                link_append = row.linked != '0;
                new_row.tail = new_msg;
                new_row.linked = row.linked + 1'b1;
                if (!link_append) begin
                  new_row.head = new_msg;
                end
                if (!row.gate) begin
                  new_row.gate = 1'b1;
                  new_row.epoch = !row.epoch;
                  evt_push = 1'b1;
                  evt_push_data = '{qp: p1_qp_q, open: 1'b1, head: new_msg};
                end
              end else begin
                credit_drop = 1'b1;
              end
            end
            LinkHalt: begin
              new_row.halt = 1'b1;
              row_write = live_i[p1_qp_q];
              credit_drop = 1'b1;
            end
            default: begin
              start_done_o = 1'b1;
              row_write = 1'b1;
              new_row.flushed = 1'b1;
              free_held = row.held_valid;
              new_row.held_valid = 1'b0;
              if (row.gate) begin
                new_row.gate = 1'b0;
                evt_push = 1'b1;
              end
              if (p1_link_q.kind == LinkFlush && !row.flushed) begin
                job_push = 1'b1;
                job_push_data.kind = JobFence;
              end
            end
          endcase
        end
        OpDone: begin
          if (active && row.linked > row.done) begin
            psn_write = 1'b1;
            row_write = 1'b1;
            new_row.done = row.done + 1'b1;
            // the scheduler has moved past a held message once it reports a later one
            free_held = row.held_valid;
            new_row.held_valid = 1'b0;
            // the gate closes only if the reported message is still the tail
            if (row.gate && row.tail == p1_msg_q) begin
              new_row.gate = 1'b0;
              evt_push = 1'b1;
            end
            walk_push = psn_lt(p1_psn_q, row.placed);
          end
        end
        OpPlaced: begin
          if (active && psn_lt(row.placed, p1_psn_q)) begin
            row_write = 1'b1;
            new_row.placed = p1_psn_q;
            walk_push = row.done != '0;
          end
        end
        OpStep: begin
          step_ok = active && row.done != '0 && row.head == p1_msg_q &&
              psn_lt(psn_rdata, row.placed);
          if (step_ok) begin
            row_write = 1'b1;
            // The last committed message may still be read by the scheduler for its
            // next link. It is held while the gate is open, and after a close it is
            // retired once the scheduler has taken the close event.
            if (row.done != MsgCountW'(1)) begin
              free_msg = 1'b1;
            end else if (row.gate) begin
              new_row.held_valid = 1'b1;
              new_row.held = p1_msg_q;
            end else begin
              retire_push = 1'b1;
            end
            new_row.head = link_rdata_i;
            new_row.linked = row.linked - 1'b1;
            new_row.done = row.done - 1'b1;
            new_row.cpl_idx = row.cpl_idx + 1'b1;
            job_push = 1'b1;
            job_push_data.kind = JobCqe;
            job_push_data.cqe_kind = side.imm ? CqeReqWriteImm : CqeReqWrite;
            job_push_data.status = CqeStatusOk;
            job_push_data.sq_idx = row.cpl_idx;
            job_push_data.wr_id = side.wr_id;
            job_push_data.byte_len = side.len;
            imm_push = side.imm;
            walk_push = row.done != MsgCountW'(1);
            walk_push_data = {p1_qp_q, link_rdata_i};
          end
        end
        OpFree: begin
          row_write = 1'b1;
          free_msg = 1'b1;
          new_row.head = link_rdata_i;
          new_row.linked = row.linked - 1'b1;
          ctl_done_o = 1'b1;
        end
        default: begin
          cfg_done_o = 1'b1;
        end
      endcase
    end
  end

  // message store
  assign alloc_o = fresh_link;
  assign body_we_o = fresh_link;
  assign body_addr_o = new_msg;
  always_comb begin
    body_wdata_o = p1_link_q.body;
    body_wdata_o.epoch = new_row.epoch;
  end
  assign tail_we_o = fresh_link;
  assign tail_qp_o = p1_qp_q;
  assign tail_epoch_o = new_row.epoch;
  assign tail_wdata_o = new_msg;
  assign link_req_o = (start && start_op inside {OpStep, OpFree}) || (fresh_link && link_append);
  assign link_we_o = p1_valid_q;
  assign link_addr_o = p1_valid_q ? row.tail : start_msg;
  assign link_wdata_o = new_msg;

  // retired messages wait for the close event of their QP to be taken
  typedef struct packed {
    logic [QpW-1:0]  qp;
    logic [MsgW-1:0] msg;
  } retire_t;

  retire_t retire_q[RetireDepth];
  logic [RetirePtrW-1:0] retire_wr_q;
  logic [RetirePtrW-1:0] retire_rd_q;
  logic [RetireCountW-1:0] retire_count_q;
  logic [$clog2(CloseMargin + 1)-1:0] close_age_q;
  logic retire_head_blocked;
  logic retire_pop;
  retire_t retire_head;

  assign retire_room = 32'(retire_count_q) < RetireDepth;
  assign retire_head = retire_q[retire_rd_q];

  always_comb begin
    retire_head_blocked = 32'(close_age_q) < CloseMargin;
    for (int index = 0; index < OutDepth; index++) begin
      logic [OutPtrW-1:0] age;
      age = OutPtrW'(index) - evt_rd_q;
      if (32'(age) < 32'(evt_count_q) && !evt_q[index].open && evt_q[index].qp == retire_head.qp)
      begin
        retire_head_blocked = 1'b1;
      end
    end
  end

  assign retire_pop = retire_count_q != '0 && !retire_head_blocked && !free_msg && !free_held &&
      !credit_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_wr_q <= '0;
      retire_rd_q <= '0;
      retire_count_q <= '0;
      close_age_q <= '0;
    end else begin
      retire_wr_q <= retire_wr_q + RetirePtrW'(retire_push);
      retire_rd_q <= retire_rd_q + RetirePtrW'(retire_pop);
      retire_count_q <= retire_count_q + RetireCountW'(retire_push) - RetireCountW'(retire_pop);
      if (evt_pop && !work_evt_o.open) begin
        close_age_q <= '0;
      end else if (32'(close_age_q) < CloseMargin) begin
        close_age_q <= close_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_push) begin
      retire_q[retire_wr_q] <= '{qp: p1_qp_q, msg: p1_msg_q};
    end
  end

  assign free_o = free_msg || free_held || retire_pop;
  assign free_msg_o = free_held ? row.held : (free_msg ? p1_msg_q : retire_head.msg);
  assign credit_ret_o = credit_drop || free_o;

  // answers
  assign ctl_next_o = link_rdata_i;
  assign start_flushed_o = row.flushed;
  assign start_head_o = row.head;
  assign start_linked_o = row.linked;
  assign start_cpl_idx_o = row.cpl_idx;
  assign cfg_row_o = row;

  // walks due for the QP control's query
  always_comb begin
    walk_busy_o = (p1_valid_q && p1_qp_q == walk_qp_i && p1_op_q inside {OpDone, OpPlaced, OpStep}) ||
        (start && start_qp == walk_qp_i && start_op inside {OpDone, OpPlaced});
    for (int index = 0; index < WalkDepth; index++) begin
      logic [WalkPtrW-1:0] age;
      age = WalkPtrW'(index) - walk_rd_q;
      if (32'(age) < 32'(walk_count_q) && walk_q[index][WalkW-1-:QpW] == walk_qp_i) begin
        walk_busy_o = 1'b1;
      end
    end
  end

  `LUG_ASSERT(one_op_in_flight, !(start && p1_valid_q))
  `LUG_ASSERT(evt_has_room, !evt_push || evt_push_ready)
  `LUG_ASSERT(imm_has_room, !imm_push || imm_push_ready)
  `LUG_ASSERT(job_has_room, !job_push || job_push_ready)
  `LUG_ASSERT(walk_has_room, !walk_push || walk_push_ready)
  `LUG_ASSERT(alloc_available, !fresh_link || alloc_valid_i)
  `LUG_ASSERT(link_in_sq_order,
              !(fresh_link) || p1_link_q.sq_idx == row.cpl_idx + SqIdxW'(row.linked))
  `LUG_ASSERT(done_within_list,
              !(p1_valid_q && p1_op_q == OpDone && active) || row.linked > row.done)
  `LUG_ASSERT(free_within_list, !(p1_valid_q && p1_op_q == OpFree) || row.linked != '0)
  // a message is held only while a later one waits in the list
  `LUG_ASSERT(held_has_successor,
              !(p1_valid_q && active && p1_op_q != OpInit && row.held_valid) || row.linked != '0)
  `LUG_ASSERT(counts_ordered,
              !(p1_valid_q && active && p1_op_q != OpInit) || row.done <= row.linked)
  `LUG_ASSERT_HANDSHAKE(evt_hold, work_evt_valid_o, work_evt_ready_i, work_evt_o)
  `LUG_ASSERT_HANDSHAKE(imm_hold, imm_cpl_valid_o, imm_cpl_ready_i, imm_cpl_qp_o)
  `LUG_ASSERT_HANDSHAKE(job_hold, job_valid_o, job_ready_i, job_o)
  `LUG_COVER(gate_closed_on_done, p1_valid_q && p1_op_q == OpDone && evt_push)
  `LUG_COVER(done_not_last,
             p1_valid_q && p1_op_q == OpDone && active && row.gate && row.tail != p1_msg_q)
  `LUG_COVER(step_completes, step_ok)

endmodule
