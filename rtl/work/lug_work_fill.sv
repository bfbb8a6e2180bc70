`include "lug_assert.svh"

module lug_work_fill
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // completions and frees, in order
    input  logic  fill_valid_i,
    output logic  fill_ready_o,
    input  fill_t fill_i,

    // completion fields, written when a message is linked
    input logic                 side_we_i,
    input logic      [MsgW-1:0] side_addr_i,
    input msg_side_t            side_wdata_i,

    // requester completion jobs and WriteIMM completions
    output logic              job_valid_o,
    input  logic              job_ready_i,
    output cq_job_t           job_o,
    output logic              imm_cpl_valid_o,
    input  logic              imm_cpl_ready_i,
    output logic    [QpW-1:0] imm_cpl_qp_o,

    // retired messages wait for their QP's close event
    output logic [QpW-1:0] retire_qp_o,
    input  logic           retire_blocked_i,

    output logic            free_o,
    output logic [MsgW-1:0] free_msg_o
);

  localparam int unsigned SideW = $bits(msg_side_t);
  localparam int unsigned JobW = $bits(cq_job_t);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned RetireDepth = 4;
  localparam int unsigned RetireCountW = $clog2(RetireDepth + 1);
  localparam int unsigned RetireW = QpW + MsgW;

  logic job_push;
  cq_job_t job_push_data;
  logic job_push_ready;
  logic [JobW-1:0] job_pop_data;
  logic [OutCountW-1:0] job_count;
  logic imm_push;
  logic imm_push_ready;
  logic [OutCountW-1:0] imm_count;
  logic retire_push;
  logic retire_push_ready;
  logic retire_valid;
  logic retire_pop;
  logic [RetireW-1:0] retire_data;
  logic [RetireCountW-1:0] retire_count;
  logic [MsgW-1:0] retire_msg;

  // stage 0: take an item and read the message's completion fields when the
  // link side is not writing them
  logic f1_valid_q;
  fill_t f1_q;
  logic room;
  logic take;
  logic side_read;

  assign room = 32'(job_count) + 2 <= OutDepth && 32'(imm_count) + 2 <= OutDepth &&
      32'(retire_count) + 2 <= RetireDepth;
  assign take = fill_valid_i && room && !(fill_i.kind == FillCqe && side_we_i);
  assign fill_ready_o = take;
  assign side_read = take && fill_i.kind == FillCqe;

  logic [SideW-1:0] side_rdata;
  msg_side_t side;

  lug_ram_sp #(
      .Depth(MsgEntries),
      .Width(SideW)
  ) u_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (side_we_i || side_read),
      .we_i   (side_we_i),
      .addr_i (side_we_i ? side_addr_i : fill_i.msg),
      .wdata_i(side_wdata_i),
      .rdata_o(side_rdata)
  );

  assign side = msg_side_t'(side_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      f1_q <= fill_i;
    end
  end

  // stage 1: job, WriteIMM completion and free
  logic f1_free;

  always_comb begin
    job_push = 1'b0;
    job_push_data = '0;
    job_push_data.qp = f1_q.qp;
    imm_push = 1'b0;
    retire_push = 1'b0;
    f1_free = 1'b0;
    if (f1_valid_q) begin
      case (f1_q.kind)
        FillCqe: begin
          job_push = 1'b1;
          job_push_data.kind = JobCqe;
          job_push_data.cqe_kind = side.imm ? CqeReqWriteImm : CqeReqWrite;
          job_push_data.status = CqeStatusOk;
          job_push_data.sq_idx = f1_q.sq_idx;
          job_push_data.wr_id = side.wr_id;
          job_push_data.byte_len = side.len;
          imm_push = side.imm;
          f1_free = f1_q.keep == KeepFree || f1_q.free_held;
          retire_push = f1_q.keep == KeepRetire;
        end
        FillFree: begin
          f1_free = 1'b1;
        end
        default: begin
          job_push = 1'b1;
          job_push_data.kind = JobFence;
        end
      endcase
    end
  end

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

  lug_fifo #(
      .Depth(OutDepth),
      .Width(QpW)
  ) u_imm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(imm_push),
      .push_ready_o(imm_push_ready),
      .push_data_i (f1_q.qp),
      .pop_valid_o (imm_cpl_valid_o),
      .pop_ready_i (imm_cpl_ready_i),
      .pop_data_o  (imm_cpl_qp_o),
      .count_o     (imm_count)
  );

  lug_fifo #(
      .Depth(RetireDepth),
      .Width(RetireW)
  ) u_retire (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(retire_push),
      .push_ready_o(retire_push_ready),
      .push_data_i ({f1_q.qp, f1_q.msg}),
      .pop_valid_o (retire_valid),
      .pop_ready_i (retire_pop),
      .pop_data_o  (retire_data),
      .count_o     (retire_count)
  );

  assign {retire_qp_o, retire_msg} = retire_data;
  assign retire_pop = retire_valid && !retire_blocked_i && !f1_free;

  assign free_o = f1_free || retire_pop;
  assign free_msg_o = !f1_free ? retire_msg : (f1_q.free_held ? f1_q.held_msg : f1_q.msg);

  `LUG_ASSERT(job_has_room, !job_push || job_push_ready)
  `LUG_ASSERT(one_free_per_item, !(f1_valid_q && f1_q.free_held && f1_q.keep == KeepFree))
  `LUG_ASSERT(imm_has_room, !imm_push || imm_push_ready)
  `LUG_ASSERT(retire_has_room, !retire_push || retire_push_ready)
  `LUG_ASSERT_HANDSHAKE(job_hold, job_valid_o, job_ready_i, job_o)
  `LUG_ASSERT_HANDSHAKE(imm_hold, imm_cpl_valid_o, imm_cpl_ready_i, imm_cpl_qp_o)
  `LUG_COVER(retire_waits, retire_valid && retire_blocked_i)

endmodule
