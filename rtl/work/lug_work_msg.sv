`include "lug_assert.svh"

module lug_work_msg
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // link side, which has the RAMs unless a scheduler read waits
    output logic                 sched_wait_o,
    input  logic                 body_we_i,
    input  logic      [MsgW-1:0] body_addr_i,
    input  msg_body_t            body_wdata_i,
    input  logic                 link_req_i,
    input  logic                 link_we_i,
    input  logic      [MsgW-1:0] link_addr_i,
    input  logic      [MsgW-1:0] link_wdata_i,
    output logic      [MsgW-1:0] link_rdata_o,
    input  logic                 tail_we_i,
    input  logic      [ QpW-1:0] tail_qp_i,
    input  logic                 tail_epoch_i,
    input  logic      [MsgW-1:0] tail_wdata_i,

    // free list
    input  logic            free_i,
    input  logic [MsgW-1:0] free_msg_i,
    input  logic            alloc_i,
    output logic            alloc_valid_o,
    output logic [MsgW-1:0] alloc_msg_o,

    // scheduler reads
    input  logic        msg_req_valid_i,
    output logic        msg_req_ready_o,
    input  msg_rd_req_t msg_req_i,
    output logic        msg_rsp_valid_o,
    output msg_t        msg_rsp_o
);

  localparam int unsigned BodyW = $bits(msg_body_t);
  localparam int unsigned FreeCountW = $clog2(MsgEntries + 1);

  // scheduler request buffer
  logic buf_valid_q;
  msg_rd_req_t buf_q;
  logic ram_free;
  logic serve;
  logic take;
  msg_rd_req_t serve_req;

  assign ram_free = !(body_we_i || link_req_i || tail_we_i);
  assign sched_wait_o = buf_valid_q;
  logic ready_q;

  // ready is a register so that it is low in reset
  assign msg_req_ready_o = ready_q;
  assign take = msg_req_valid_i && msg_req_ready_o;
  assign serve = ram_free && (buf_valid_q || take);
  assign serve_req = buf_valid_q ? buf_q : msg_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      buf_valid_q <= (buf_valid_q && !serve) || (take && !(serve && !buf_valid_q));
      ready_q <= !((buf_valid_q && !serve) || (take && !(serve && !buf_valid_q)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !(serve && !buf_valid_q)) begin
      buf_q <= msg_req_i;
    end
  end

  // message RAMs
  logic [BodyW-1:0] body_rdata;
  logic [MsgW-1:0] link_rdata;
  logic [MsgW:0] tail_rdata;

  lug_ram_sp #(
      .Depth(MsgEntries),
      .Width(BodyW)
  ) u_body (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (body_we_i || serve),
      .we_i   (body_we_i),
      .addr_i (body_we_i ? body_addr_i : serve_req.msg),
      .wdata_i(body_wdata_i),
      .rdata_o(body_rdata)
  );

  lug_ram_sp #(
      .Depth(MsgEntries),
      .Width(MsgW)
  ) u_link (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (link_req_i || serve),
      .we_i   (link_req_i && link_we_i),
      .addr_i (link_req_i ? link_addr_i : serve_req.msg),
      .wdata_i(link_wdata_i),
      .rdata_o(link_rdata)
  );

  // A next link is valid when the message is not the tail and belongs to the
  // current chain. A message linked while the gate was closed starts a new
  // chain, announced by the open event, so a late read of the old tail never
  // shows it.
  lug_ram_sp #(
      .Depth(NumQp),
      .Width(MsgW + 1)
  ) u_tail (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (tail_we_i || serve),
      .we_i   (tail_we_i),
      .addr_i (tail_we_i ? tail_qp_i : serve_req.qp),
      .wdata_i({tail_epoch_i, tail_wdata_i}),
      .rdata_o(tail_rdata)
  );

  assign link_rdata_o = link_rdata;

  // response, registered
  logic read_q;
  logic [MsgW-1:0] read_msg_q;
  msg_body_t body;

  assign body = msg_body_t'(body_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      msg_rsp_valid_o <= 1'b0;
    end else begin
      read_q <= serve;
      msg_rsp_valid_o <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (serve) begin
      read_msg_q <= serve_req.msg;
    end
    if (read_q) begin
      msg_rsp_o.local_addr <= body.local_addr;
      msg_rsp_o.remote_va <= body.remote_va;
      msg_rsp_o.rkey <= body.rkey;
      msg_rsp_o.len <= body.len;
      msg_rsp_o.imm <= body.imm;
      msg_rsp_o.imm_data <= body.imm_data;
      msg_rsp_o.next_valid <= read_msg_q != tail_rdata[MsgW-1:0] && body.epoch == tail_rdata[MsgW];
      msg_rsp_o.next <= link_rdata;
    end
  end

  // free list: handles never used come from a counter, so reset needs no loop
  logic [FreeCountW-1:0] fresh_q;
  logic fresh_left;
  logic free_pop_valid;
  logic free_push_ready;
  logic [MsgW-1:0] free_head;
  logic [FreeCountW-1:0] free_count;

  assign fresh_left = 32'(fresh_q) < MsgEntries;
  assign alloc_valid_o = free_pop_valid || fresh_left;
  assign alloc_msg_o = free_pop_valid ? free_head : MsgW'(fresh_q);

  lug_fifo_ram #(
      .Depth(MsgEntries),
      .Width(MsgW)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(free_i),
      .push_ready_o(free_push_ready),
      .push_data_i (free_msg_i),
      .pop_valid_o (free_pop_valid),
      .pop_ready_i (alloc_i),
      .pop_data_o  (free_head),
      .count_o     (free_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (alloc_i && !free_pop_valid) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  `LUG_ASSERT(alloc_available, !alloc_i || alloc_valid_o)
  `LUG_ASSERT(free_has_room, !free_i || free_push_ready)
  `LUG_ASSERT(handles_conserved, 32'(free_count) + MsgEntries - 32'(fresh_q) <= MsgEntries)
  `LUG_ASSERT(free_in_range, !free_i || 32'(free_msg_i) < MsgEntries)
  `LUG_ASSERT(request_in_range, !take || 32'(msg_req_i.msg) < MsgEntries)
  // the link side lets a waiting read go within two cycles
  `LUG_ASSERT(read_waits_two, !(buf_valid_q && $past(buf_valid_q) && $past(buf_valid_q, 2)))
  `LUG_ASSERT_KNOWN(rsp_valid_known, msg_rsp_valid_o)

endmodule
