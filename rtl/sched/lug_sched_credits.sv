`include "lug_assert.svh"

module lug_sched_credits
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
#(
    localparam int unsigned PinW = $clog2(PinSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            take_ift_i,
    input logic            take_blk_i,
    input logic            take_lines_i,
    input logic [ LineW:0] lines_i,
    input logic            take_pin_i,
    input logic [PosW-1:0] pin_pos_i,
    input logic [     1:0] ift_ret_i,
    input logic [     1:0] blk_ret_i,
    input logic [     1:0] line_ret_i,
    input logic            pin_release_i,

    input  logic [LineW:0] room_lines_i,
    output logic           room_o,

    output logic [  IftW:0] ift_free_o,
    output logic [  BlkW:0] blk_free_o,
    output logic [ LineW:0] line_free_o,
    output logic [PosW-1:0] alloc_pos_o,
    output logic [  PinW:0] pin_count_o
);

  localparam logic [PosW-1:0] PbufSpan = PosW'(PbufLines);

  logic [      IftW:0]           ift_free_q;
  logic [      BlkW:0]           blk_free_q;
  logic [     LineW:0]           line_free_q;
  logic [    PosW-1:0]           alloc_pos_q;
  logic [PinSlots-1:0][PosW-1:0] pin_pos_q;
  logic [    PinW-1:0]           pin_head_q;
  logic [      PinW:0]           pin_count_q;
  logic [PinSlots-1:0]           pin_room;

  // credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ift_free_q  <= (IftW + 1)'(IftEntries);
      blk_free_q  <= (BlkW + 1)'(NumBlocks);
      line_free_q <= (LineW + 1)'(PbufLines);
      alloc_pos_q <= '0;
    end else begin
      ift_free_q  <= ift_free_q - (IftW + 1)'(take_ift_i) + (IftW + 1)'(ift_ret_i);
      blk_free_q  <= blk_free_q - (BlkW + 1)'(take_blk_i) + (BlkW + 1)'(blk_ret_i);
      line_free_q <= line_free_q - (take_lines_i ? lines_i : '0) + (LineW + 1)'(line_ret_i);
      if (take_lines_i) begin
        alloc_pos_q <= alloc_pos_q + PosW'(lines_i);
      end
    end
  end

  // pins, released in commit order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_head_q  <= '0;
      pin_count_q <= '0;
    end else begin
      if (pin_release_i) begin
        pin_head_q <= pin_head_q + 1'b1;
      end
      pin_count_q <= pin_count_q + (PinW + 1)'(take_pin_i) - (PinW + 1)'(pin_release_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_pin_i) begin
      pin_pos_q[pin_head_q+PinW'(pin_count_q)] <= pin_pos_i;
    end
  end

  // pinned lines bound how far allocation may run ahead
  for (genvar i = 0; i < PinSlots; i++) begin : g_pin_room
    logic [PinW-1:0] index;
    logic [PosW-1:0] headroom;
    assign index = pin_head_q + PinW'(i);
    assign headroom = pin_pos_q[index] + PbufSpan - alloc_pos_q;
    assign pin_room[i] = (PinW + 1)'(i) >= pin_count_q || headroom >= PosW'(room_lines_i);
  end

  assign room_o = &pin_room;
  assign ift_free_o = ift_free_q;
  assign blk_free_o = blk_free_q;
  assign line_free_o = line_free_q;
  assign alloc_pos_o = alloc_pos_q;
  assign pin_count_o = pin_count_q;

  `LUG_ASSERT(ift_in_range, 32'(ift_free_q) <= IftEntries)
  `LUG_ASSERT(blk_in_range, 32'(blk_free_q) <= NumBlocks)
  `LUG_ASSERT(lines_in_range, 32'(line_free_q) <= PbufLines)
  `LUG_ASSERT(pins_in_range, 32'(pin_count_q) <= PinSlots)
  `LUG_ASSERT(pin_release_expected, !pin_release_i || pin_count_q != '0)
  `LUG_ASSERT(pin_slot_free, !take_pin_i || 32'(pin_count_q) < PinSlots)
  `LUG_COVER(ift_credits_zero, ift_free_q == '0)
  `LUG_COVER(line_credits_zero, line_free_q == '0)
  `LUG_COVER(block_credits_zero, blk_free_q == '0)

endmodule
