`include "lug_assert.svh"

// A read is issued only while the line queue has a slot for it, counting the
// reads still in flight and the slot the beat stage frees in this cycle.
module lug_framer_read
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_framer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     rd_desc_valid_i,
    output logic     rd_desc_pop_o,
    input  rd_desc_t rd_desc_i,

    output logic                               buf_rd_valid_o,
    output logic [       LineW-1:0]            buf_rd_line_o,
    output logic                               buf_rd_free_o,
    input  logic [         DpW-1:0]            buf_rd_data_i,
    input  logic [BufFillPorts-1:0]            buf_fill_valid_i,
    input  logic [BufFillPorts-1:0][LineW-1:0] buf_fill_line_i,

    output logic      [1:0] line_ret_o,
    output logic            pin_release_o,
    output logic            tag_valid_o,
    output line_tag_t       tag_o,

    output logic [LineCountW-1:0]          line_count_o,
    output logic [           1:0][DpW-1:0] line_head_o,
    input  logic [           1:0]          line_pop_i,

    output logic waiting_o,
    output logic issuing_o,
    output logic in_flight_o,
    output logic skipping_o
);

  localparam int unsigned TokenStages = BufRdLatency + 1;
  localparam int unsigned PtrW = $clog2(LineFifoDepth);
  localparam int unsigned MaxFree = 3;

  rd_desc_t desc;
  logic [LineW:0] index_q;
  logic [LineW:0] left;
  logic [LineCountW-1:0] slots_q;
  logic [LineCountW-1:0] slots_after_pop;
  logic room;
  logic reads;
  logic present;
  logic issue;
  logic done;
  logic [LineW-1:0] line;

  assign desc = rd_desc_i;
  assign left = desc.lines - index_q;
  assign line = desc.line + index_q[LineW-1:0];
  assign slots_after_pop = slots_q - LineCountW'(line_pop_i);
  assign room = 32'(slots_after_pop) < LineFifoDepth;
  assign reads = rd_desc_valid_i && !desc.no_path && left != '0;

  // presence scoreboard
  logic [PbufLines-1:0] present_q;
  logic [PbufLines-1:0] present_set;
  logic [PbufLines-1:0] present_clear;
  logic fill_hit;

  always_comb begin
    fill_hit = 1'b0;
    for (int unsigned b = 0; b < BufFillPorts; b++) begin
      fill_hit |= buf_fill_valid_i[b] && buf_fill_line_i[b] == line;
    end
  end

  assign present = present_q[line] || fill_hit;

  always_comb begin
    issue = 1'b0;
    done  = 1'b0;
    if (rd_desc_valid_i) begin
      if (desc.no_path || left == '0) begin
        done = 1'b1;
      end else begin
        issue = (desc.resident || present) && room;
        done  = issue && left == (LineW + 1)'(1);
      end
    end
  end

  assign rd_desc_pop_o = done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (done) begin
      index_q <= '0;
    end else if (issue) begin
      index_q <= index_q + 1'b1;
    end
  end

  always_comb begin
    present_set   = '0;
    present_clear = '0;
    for (int unsigned b = 0; b < BufFillPorts; b++) begin
      if (buf_fill_valid_i[b]) begin
        present_set[buf_fill_line_i[b]] = 1'b1;
      end
    end
    if (issue && !desc.resident) begin
      present_clear[line] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else begin
      present_q <= (present_q | present_set) & ~present_clear;
    end
  end

  // buffer port, pins and owner tags
  logic rd_valid_q;
  logic [LineW-1:0] rd_line_q;
  logic rd_free_q;
  logic pin_q;
  logic tag_valid_q;
  line_tag_t tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      rd_free_q   <= 1'b0;
      pin_q       <= 1'b0;
      tag_valid_q <= 1'b0;
    end else begin
      rd_valid_q  <= issue;
      rd_free_q   <= issue && !desc.resident;
      pin_q       <= done && desc.resident;
      tag_valid_q <= done && issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      rd_line_q <= line;
    end
    if (done && issue) begin
      tag_q.qp   <= desc.qp;
      tag_q.rtx  <= desc.rtx;
      tag_q.line <= desc.line;
      tag_q.lap  <= desc.lap;
      tag_q.psn  <= desc.psn;
      tag_q.ift  <= desc.ift;
      tag_q.gen  <= desc.gen;
    end
  end

  assign buf_rd_valid_o = rd_valid_q;
  assign buf_rd_line_o  = rd_line_q;
  assign buf_rd_free_o  = rd_free_q;
  assign pin_release_o  = pin_q;
  assign tag_valid_o    = tag_valid_q;
  assign tag_o          = tag_q;

  // Credit returns, in ring order and at most three a cycle, leave in the cycle after the read,
  // because at 4 KB the ring holds barely the packets that cover the host latency.
  logic [LineW:0] release_lines;
  logic [LineW:0] owed;
  logic [LineW:0] pending_q;
  logic [1:0] ret;
  logic [1:0] line_ret_q;

  always_comb begin
    if (issue) begin
      release_lines = (LineW + 1)'(!desc.resident);
    end else if (rd_desc_valid_i && desc.no_path && !desc.resident) begin
      release_lines = desc.lines;
    end else begin
      release_lines = '0;
    end
  end

  assign owed = pending_q + release_lines;
  assign ret  = (owed > (LineW + 1)'(MaxFree)) ? 2'(MaxFree) : 2'(owed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      line_ret_q <= '0;
    end else begin
      pending_q  <= owed - (LineW + 1)'(ret);
      line_ret_q <= ret;
    end
  end

  assign line_ret_o = line_ret_q;

  // rotation of each read, in step with the buffer latency
  logic [TokenStages-1:0] token_valid_q;
  logic [TokenStages-1:0][DpByteW-1:0] token_rot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= '0;
    end else begin
      token_valid_q <= {token_valid_q[TokenStages-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    token_rot_q <= {token_rot_q[TokenStages-2:0], desc.rot};
  end

  // byte rotator, lane i to lane i + rot
  logic push;
  logic [DpByteW-1:0] rot;
  logic [DpByteW:0][DpW-1:0] rotate_stage;

  assign push = token_valid_q[TokenStages-1];
  assign rot = token_rot_q[TokenStages-1];
  assign rotate_stage[0] = buf_rd_data_i;

  for (genvar k = 0; k < DpByteW; k++) begin : g_rotate
    localparam int unsigned Bits = 8 << k;
    assign rotate_stage[k+1] = rot[k] ?
        {rotate_stage[k][DpW-1-Bits:0], rotate_stage[k][DpW-1-:Bits]} : rotate_stage[k];
  end

  // line queue with two heads; four lines keep one read per cycle going
  logic [DpW-1:0] line_q[LineFifoDepth];
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [LineCountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      slots_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PtrW'(push);
      read_ptr_q  <= read_ptr_q + PtrW'(line_pop_i);
      count_q     <= count_q + LineCountW'(push) - LineCountW'(line_pop_i);
      slots_q     <= slots_after_pop + LineCountW'(issue);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      line_q[write_ptr_q] <= rotate_stage[DpByteW];
    end
  end

  assign line_count_o = count_q;
  assign line_head_o[0] = line_q[read_ptr_q];
  assign line_head_o[1] = line_q[read_ptr_q+1'b1];

  assign waiting_o = reads && !desc.resident && !present;
  assign issuing_o = issue;
  assign in_flight_o = token_valid_q != '0;
  assign skipping_o = rd_desc_valid_i && (desc.no_path || left == '0);

  `LUG_ASSERT(pop_within_count, 32'(line_pop_i) <= 32'(count_q))
  `LUG_ASSERT(slots_cover_count, 32'(slots_q) >= 32'(count_q))
  `LUG_ASSERT(slots_in_range, 32'(slots_q) <= LineFifoDepth)
  `LUG_ASSERT(pop_count_range, line_pop_i != 2'd3)
  `LUG_ASSERT(index_in_packet, !rd_desc_valid_i || index_q <= desc.lines)
  `LUG_ASSERT(lines_fit_buffer, !rd_desc_valid_i || 32'(desc.lines) <= PbufLines)
  `LUG_ASSERT(pending_in_range, 32'(owed) <= PbufLines)
  `LUG_ASSERT(fill_of_absent_line, (present_set & present_q) == '0)
  `LUG_ASSERT(
      fills_differ,
      !(buf_fill_valid_i[0] && buf_fill_valid_i[1] && buf_fill_line_i[0] == buf_fill_line_i[1]))
  `LUG_ASSERT(read_of_present_line, !issue || desc.resident || present)
  `LUG_ASSERT(tag_with_last_read, tag_valid_o |-> buf_rd_valid_o)
  `LUG_ASSERT_KNOWN(read_valid_known, buf_rd_valid_o)
  `LUG_ASSERT_KNOWN(fill_valid_known, buf_fill_valid_i)
  `LUG_ASSERT_KNOWN(tag_valid_known, tag_valid_o)

endmodule
