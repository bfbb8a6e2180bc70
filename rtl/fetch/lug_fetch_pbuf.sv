`include "lug_assert.svh"

// A framer read owns its bank for the cycle, and a write for that bank waits
// in the bank's queue.
module lug_fetch_pbuf
  import lug_cfg_pkg::*;
  import lug_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             wr_valid_i,
    output logic             wr_ready_o,
    input  logic [LineW-1:0] wr_line_i,
    input  logic [  DpW-1:0] wr_data_i,

    input  logic             rd_valid_i,
    input  logic [LineW-1:0] rd_line_i,
    input  logic             rd_free_i,
    output logic [  DpW-1:0] rd_data_o,

    output logic [PbufBanks-1:0]            fill_valid_o,
    output logic [PbufBanks-1:0][LineW-1:0] fill_line_o
);

  logic [PbufBanks-1:0] queue_push;
  logic [PbufBanks-1:0] queue_ready;
  logic [PbufBanks-1:0] queue_valid;
  logic [PbufBanks-1:0] queue_pop;
  bank_write_t [PbufBanks-1:0] queue_head;
  bank_write_t wr_entry;

  logic [PbufBanks-1:0] bank_req;
  logic [PbufBanks-1:0] bank_we;
  logic [PbufBanks-1:0][BankAddrW-1:0] bank_addr;
  logic [PbufBanks-1:0][DpW-1:0] bank_rdata;

  assign wr_entry.addr = wr_line_i[LineW-1:1];
  assign wr_entry.data = wr_data_i;
  assign wr_ready_o = queue_ready[wr_line_i[0]];

  for (genvar b = 0; b < PbufBanks; b++) begin : g_bank
    logic read_here;

    assign read_here = rd_valid_i && rd_line_i[0] == b[0];
    assign queue_push[b] = wr_valid_i && wr_line_i[0] == b[0];
    assign queue_pop[b] = queue_valid[b] && !read_here;

    lug_fifo #(
        .Depth(WriteQueueDepth),
        .Width($bits(bank_write_t))
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (1'b0),
        .push_valid_i(queue_push[b]),
        .push_ready_o(queue_ready[b]),
        .push_data_i (wr_entry),
        .pop_valid_o (queue_valid[b]),
        .pop_ready_i (queue_pop[b]),
        .pop_data_o  (queue_head[b]),
        /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
        .count_o     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign bank_req[b]  = read_here || queue_pop[b];
    assign bank_we[b]   = !read_here;
    assign bank_addr[b] = read_here ? rd_line_i[LineW-1:1] : queue_head[b].addr;

    lug_ram_sp #(
        .Depth(BankLines),
        .Width(DpW)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(queue_head[b].data),
        .rdata_o(bank_rdata[b])
    );
  end

  // lines written, registered for the framer's own presence scoreboard
  logic [PbufBanks-1:0] fill_valid_q;
  logic [PbufBanks-1:0][LineW-1:0] fill_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= '0;
    end else begin
      fill_valid_q <= queue_pop;
    end
  end

  for (genvar b = 0; b < PbufBanks; b++) begin : g_fill
    always_ff @(posedge clk_i) begin
      if (queue_pop[b]) begin
        fill_line_q[b] <= {queue_head[b].addr, 1'(b)};
      end
    end
  end

  assign fill_valid_o = fill_valid_q;
  assign fill_line_o  = fill_line_q;

  // read data, registered one cycle after the bank
  logic rd_valid_q;
  logic rd_bank_q;
  logic [DpW-1:0] rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_bank_q  <= 1'b0;
    end else begin
      rd_valid_q <= rd_valid_i;
      if (rd_valid_i) begin
        rd_bank_q <= rd_line_i[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      rd_data_q <= bank_rdata[rd_bank_q];
    end
  end

  assign rd_data_o = rd_data_q;

  `LUG_ASSERT_KNOWN(read_known, rd_valid_i)
  `LUG_ASSERT_KNOWN(read_line_known, !rd_valid_i || !$isunknown({rd_line_i, rd_free_i}))
  `LUG_ASSERT_KNOWN(write_known, wr_valid_i)
  `LUG_ASSERT(fill_reported, fill_valid_o == $past(queue_pop))

  // Presence is kept here for the checks only, because the framer keeps its own copy from the
  // fill reports.
`ifndef SYNTHESIS
  logic [PbufLines-1:0] present_q;
  logic [PbufLines-1:0] present_set;
  logic [PbufLines-1:0] present_clear;

  always_comb begin
    present_set   = '0;
    present_clear = '0;
    for (int unsigned b = 0; b < PbufBanks; b++) begin
      if (queue_pop[b]) begin
        present_set[{queue_head[b].addr, 1'(b)}] = 1'b1;
      end
    end
    if (rd_valid_i && rd_free_i) begin
      present_clear[rd_line_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else begin
      present_q <= (present_q | present_set) & ~present_clear;
    end
  end

  `LUG_ASSERT(free_of_present_line, !(rd_valid_i && rd_free_i) || present_q[rd_line_i])
  `LUG_ASSERT(no_set_and_clear, (present_set & present_clear) == '0)
  `LUG_ASSERT(write_to_absent_line, (present_set & present_q) == '0)
`endif

endmodule
