`include "lug_assert.svh"

module lug_sched_half
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
#(
    localparam int unsigned PinW = $clog2(PinSlots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic odd_i,

    input logic                      valid_i,
    // the stage reads a few fields of the operation and its row
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_op_t                 op_i,
    input sched_row_t                row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      imm_i,
    input logic       [AxiAddrW-1:0] local_i,
    input logic       [        63:0] remote_i,
    input logic       [ MsgLenW-1:0] remaining_i,
    input logic       [ MsgLenW-1:0] done_i,
    input logic       [    PsnW-1:0] span_i,
    input logic       [ PktLenW-1:0] mtu_i,

    input  logic             room_i,
    input  logic [LineW-1:0] alloc_line_i,
    input  logic [   PinW:0] pin_count_i,
    input  logic             tag_match_i,
    input  logic [ LapW-1:0] tag_lap_i,
    output logic [  LineW:0] lines_o,

    output sched_half_t half_o
);

  logic                        h_valid_q;
  logic [         PktLenW-1:0] h_len_q;
  logic [             LineW:0] h_lines_q;
  logic                        h_first_q;
  logic                        h_last_q;
  logic [         MsgLenW-1:0] h_rest_q;
  logic                        h_spent_q;
  logic [           MsgLenW:0] h_local_low_q;
  logic [           MsgLenW:0] h_remote_low_q;
  logic [AxiAddrW-MsgLenW-1:0] h_local_high_q;
  logic [        63-MsgLenW:0] h_remote_high_q;
  logic                        h_new_block_q;
  logic                        h_edge_ok_q;
  logic                        h_imm_ok_q;
  logic                        h_room_ok_q;
  logic                        h_resident_q;
  logic [            LapW-1:0] h_line_lap_q;
  logic [            PsnW-1:0] h_init_edge_q;
  logic [            PsnW-1:0] h_last_psn_q;
  logic [            PsnW-1:0] init_span;
  logic [         PktLenW-1:0] h_len;
  logic [             LineW:0] h_lines;
  logic                        h_first;
  logic [         ImmMsnW-1:0] imm_in_flight;
  logic [           MsgLenW:0] local_low;
  logic [           MsgLenW:0] remote_low;
  logic [AxiAddrW-MsgLenW-1:0] local_high_next;
  logic [        63-MsgLenW:0] remote_high_next;
  logic [           LineW-1:0] line_age;

  assign h_first = row_i.offset == '0;
  assign imm_in_flight = row_i.imm_msn - row_i.imm_done;

  // initial window of a QP made ready
  always_comb begin
    if (row_i.mpr_max_blocks == '0) begin
      init_span = PsnW'(BlockPsns);
    end else if (32'(row_i.mpr_max_blocks) > MaxMprBlocks) begin
      init_span = PsnW'(MaxMprBlocks * BlockPsns);
    end else begin
      init_span = PsnW'(row_i.mpr_max_blocks) << BlockPsnW;
    end
  end

  always_comb begin
    if (op_i.kind == OpRetx) begin
      h_len = op_i.retx.len;
    end else if (remaining_i > MsgLenW'(mtu_i)) begin
      h_len = mtu_i;
    end else begin
      h_len = PktLenW'(remaining_i);
    end
  end

  // packet addresses as carry-select sums, the upper halves incremented beside the lower add
  assign local_low = {1'b0, local_i[MsgLenW-1:0]} + {1'b0, done_i};
  assign remote_low = {1'b0, remote_i[MsgLenW-1:0]} + {1'b0, done_i};
  assign local_high_next = local_i[AxiAddrW-1:MsgLenW] + 1'b1;
  assign remote_high_next = remote_i[63:MsgLenW] + 1'b1;

  // A pin holds allocation one lap short of its first line. A line allocated more than half a
  // lap ago lies close ahead of the allocation, and its pin is released only once the framer has
  // read every earlier packet, some waiting for host reads, so such a retransmit reads the host.
  assign line_age = alloc_line_i - op_i.retx.line - 1'b1;

  assign h_lines = host_lines(local_i[DpByteW-1:0] + done_i[DpByteW-1:0], h_len);
  assign lines_o = h_lines;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_q <= 1'b0;
    end else begin
      h_valid_q <= !odd_i && valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    h_len_q <= h_len;
    h_lines_q <= h_lines;
    h_first_q <= (op_i.kind == OpRetx) ? op_i.retx.first : h_first;
    h_last_q <= (op_i.kind == OpRetx) ? op_i.retx.last : remaining_i <= MsgLenW'(mtu_i);
    h_rest_q <= (remaining_i > MsgLenW'(mtu_i)) ? remaining_i - MsgLenW'(mtu_i) : '0;
    h_spent_q <= $signed(row_i.deficit - DeficitW'(h_len)) <= 0;
    h_local_low_q <= local_low;
    h_remote_low_q <= remote_low;
    h_local_high_q <= local_high_next;
    h_remote_high_q <= remote_high_next;
    h_new_block_q <= row_i.next_psn[BlockPsnW-1:0] == '0 || row_i.need_block;
    h_edge_ok_q <= psn_lt((op_i.kind == OpRetx) ? op_i.retx.psn : row_i.next_psn, row_i.edge_psn);
    h_imm_ok_q <= !(imm_i && h_first) || imm_in_flight < row_i.imm_limit;
    h_room_ok_q <= room_i;
    h_resident_q <= op_i.kind == OpRetx && h_lines != '0 && tag_match_i &&
        32'(pin_count_i) < PinSlots && !line_age[LineW-1];
    h_line_lap_q <= tag_lap_i;
    h_init_edge_q <= psn_block_start(op_i.psn) + init_span;
    h_last_psn_q <= (h_first ? row_i.next_psn : row_i.msg_first_psn) + span_i;
  end

  // the carry of the lower half picks the upper half in the second half, off the decision path
  assign half_o = '{
          valid: h_valid_q,
          len: h_len_q,
          lines: h_lines_q,
          first: h_first_q,
          last: h_last_q,
          rest: h_rest_q,
          spent: h_spent_q,
          local_addr: {
            h_local_low_q[MsgLenW] ? h_local_high_q : local_i[AxiAddrW-1:MsgLenW],
            h_local_low_q[MsgLenW-1:0]
          },
          remote_va: {
            h_remote_low_q[MsgLenW] ? h_remote_high_q : remote_i[63:MsgLenW],
            h_remote_low_q[MsgLenW-1:0]
          },
          new_block: h_new_block_q,
          edge_ok: h_edge_ok_q,
          imm_ok: h_imm_ok_q,
          room_ok: h_room_ok_q,
          resident: h_resident_q,
          line_lap: h_line_lap_q,
          init_edge: h_init_edge_q,
          last_psn: h_last_psn_q
      };

endmodule
