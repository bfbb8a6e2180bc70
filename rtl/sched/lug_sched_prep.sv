`include "lug_assert.svh"

module lug_sched_prep
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                       entry_valid_i,
    output logic                       entry_ready_o,
    input  sched_entry_t               entry_i,
    input  logic         [MsgLenW-1:0] entry_offset_i,

    input  logic msg_valid_i,
    output logic msg_ready_o,
    input  msg_t msg_i,

    input logic           close_valid_i,
    input logic [QpW-1:0] close_qp_i,

    input logic                 cfg_write_i,
    input logic       [QpW-1:0] cfg_qp_i,
    input sched_qpc_t           cfg_qpc_i,

    input  logic        load_i,
    output logic        valid_o,
    output sched_prep_t prep_o
);

  logic                       valid_q;
  sched_prep_t                prep_q;
  logic                       take;
  logic        [ MsgLenW-1:0] len_m1;
  logic        [ PktLenW-1:0] mtu;
  logic        [DeficitW-1:0] quantum;
  logic                       cfg_hit_entry;
  logic                       cfg_hit;

  assign len_m1 = msg_i.len - 1'b1;
  assign mtu = mtu_bytes(entry_i.row.mtu);
  assign quantum = (entry_i.row.quantum == '0) ? DeficitW'(mtu) :
      DeficitW'({entry_i.row.quantum, 6'b0});

  // a context write also lands in every copy of the row still in flight, since that copy is
  // written back later
  assign cfg_hit_entry = cfg_write_i && entry_i.op.qp == cfg_qp_i;
  assign cfg_hit = cfg_write_i && valid_q && prep_q.entry.op.qp == cfg_qp_i;

  assign take = entry_valid_i && (!entry_i.need_msg || msg_valid_i) && (!valid_q || load_i);
  assign entry_ready_o = take;
  assign msg_ready_o = take && entry_i.need_msg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (take) begin
      valid_q <= 1'b1;
    end else if (load_i) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      prep_q.entry <= entry_i;
      prep_q.entry.stop <= entry_i.stop || (close_valid_i && close_qp_i == entry_i.op.qp);
      prep_q.msg <= entry_i.need_msg ?
      '{
          rkey: msg_i.rkey,
          len: msg_i.len,
          imm: msg_i.imm,
          imm_data: msg_i.imm_data,
          next_valid: msg_i.next_valid,
          next: msg_i.next
      }
      : '0;
      // the offset is added in the move to C, to keep the turn queue's head select off the adders
      prep_q.local_addr <= msg_i.local_addr;
      prep_q.remote_va <= msg_i.remote_va;
      prep_q.len <= msg_i.len;
      prep_q.offset <= entry_offset_i;
      prep_q.span <= (msg_i.len == '0) ? '0 : PsnW'(len_m1 >> mtu_log2(entry_i.row.mtu));
      prep_q.mtu <= mtu;
      prep_q.deficit <= (entry_i.row.deficit <= 0) ? entry_i.row.deficit + $signed(
          quantum
      ) : entry_i.row.deficit;
    end else if (valid_q && close_valid_i && close_qp_i == prep_q.entry.op.qp) begin
      prep_q.entry.stop <= 1'b1;
    end
    if (take ? cfg_hit_entry : cfg_hit) begin
      prep_q.entry.row.mtu <= cfg_qpc_i.mtu;
      prep_q.entry.row.quantum <= cfg_qpc_i.quantum;
      prep_q.entry.row.mpr_max_blocks <= cfg_qpc_i.mpr_max_blocks;
      prep_q.entry.row.imm_ring_log2 <= cfg_qpc_i.imm_ring_log2;
    end
  end

  assign valid_o = valid_q;
  assign prep_o  = prep_q;

  `LUG_ASSERT(load_only_when_valid, !load_i || valid_q)
  `LUG_ASSERT(msg_only_with_entry, !msg_ready_o || entry_valid_i)

endmodule
