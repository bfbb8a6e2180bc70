`include "lug_assert.svh"

module lug_rx_buf
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // line allocation by the parser
    input  logic                    alloc_i,
    input  logic [RxLineCountW-1:0] alloc_lines_i,
    output logic                    alloc_ok_o,
    output logic [  RxBufLineW-1:0] alloc_line_o,
    output logic [     LedgerW-1:0] alloc_slot_o,

    // payload lines from the parser
    input logic                  wr_valid_i,
    input logic [RxBufLineW-1:0] wr_line_i,
    input logic [    PlaneW-1:0] wr_data_i,

    // fates: two parser releases, one merge decision
    input logic               rel_a_valid_i,
    input logic [LedgerW-1:0] rel_a_slot_i,
    input logic               rel_b_valid_i,
    input logic [LedgerW-1:0] rel_b_slot_i,
    input logic               fate_valid_i,
    input logic [LedgerW-1:0] fate_slot_i,
    input logic               fate_dl_i,

    // lines freed by the delivery layer, in dispatch order
    input logic                    free_valid_i,
    input logic [RxLineCountW-1:0] free_lines_i,

    // datapath-wide read from any line; data one cycle later
    input  logic                  rd_valid_i,
    input  logic [RxBufLineW-1:0] rd_line_i,
    output logic [       DpW-1:0] rd_data_o,

    output logic [RxLineCountW-1:0] used_o
);

  // ledger of frames holding lines, in allocation order
  logic [LedgerDepth-1:0][RxLineCountW-1:0] lines_q;
  rx_fate_e [LedgerDepth-1:0] fate_q;
  logic [LedgerW-1:0] head_q;
  logic [LedgerW-1:0] tail_q;
  logic [LedgerW:0] count_q;
  logic [RxBufLineW-1:0] write_ptr_q;
  logic [RxLineCountW-1:0] used_q;
  logic [RxLineCountW-1:0] credit_q;
  logic alloc;
  logic retire;
  logic retire_dl;
  logic [RxLineCountW-1:0] head_lines;

  assign alloc_ok_o = 32'(used_q) + 32'(alloc_lines_i) <= RxBufLines && 32'(count_q) < LedgerDepth;
  assign alloc_line_o = write_ptr_q;
  assign alloc_slot_o = tail_q;
  assign alloc = alloc_i && alloc_ok_o;
  assign used_o = used_q;

  // the head leaves once released, or once the delivery layer has freed its lines
  assign head_lines = lines_q[head_q];
  assign retire_dl = count_q != '0 && fate_q[head_q] == FateDelivery && credit_q >= head_lines;
  assign retire = count_q != '0 && (fate_q[head_q] == FateReleased || retire_dl);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      write_ptr_q <= '0;
      used_q      <= '0;
      credit_q    <= '0;
      for (int unsigned i = 0; i < LedgerDepth; i++) begin
        fate_q[i] <= FatePending;
      end
    end else begin
      if (alloc) begin
        tail_q         <= tail_q + 1'b1;
        write_ptr_q    <= write_ptr_q + RxBufLineW'(alloc_lines_i);
        fate_q[tail_q] <= FatePending;
      end
      if (rel_a_valid_i) begin
        fate_q[rel_a_slot_i] <= FateReleased;
      end
      if (rel_b_valid_i) begin
        fate_q[rel_b_slot_i] <= FateReleased;
      end
      if (fate_valid_i) begin
        fate_q[fate_slot_i] <= fate_dl_i ? FateDelivery : FateReleased;
      end
      if (retire) begin
        head_q <= head_q + 1'b1;
      end
      count_q  <= count_q + (LedgerW + 1)'(alloc) - (LedgerW + 1)'(retire);
      used_q   <= used_q + (alloc ? alloc_lines_i : '0) - (retire ? head_lines : '0);
      credit_q <= credit_q + (free_valid_i ? free_lines_i : '0) - (retire_dl ? head_lines : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      lines_q[tail_q] <= alloc_lines_i;
    end
  end

  // line banks; bank b holds the lines whose low bits are b
  logic [RxBanks-1:0] bank_we;
  logic [RxBanks-1:0][RxRowW-1:0] bank_raddr;
  logic [RxBanks-1:0][PlaneW-1:0] bank_rdata;
  logic [RxBankW-1:0] rotate_q;

  for (genvar b = 0; b < RxBanks; b++) begin : g_bank
    // the low bits name the bank
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RxBufLineW-1:0] bank_line;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RxBankW-1:0] bank_step;

    // first line at or after the read line that lives in this bank
    assign bank_step = RxBankW'(b) - RxBankW'(rd_line_i);
    assign bank_line = rd_line_i + RxBufLineW'(bank_step);
    assign bank_raddr[b] = bank_line[RxBufLineW-1-:RxRowW];
    assign bank_we[b] = wr_valid_i && RxBankW'(wr_line_i) == RxBankW'(b);

    lug_ram_1r1w #(
        .Depth(RxRows),
        .Width(PlaneW)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (bank_we[b]),
        .waddr_i(wr_line_i[RxBufLineW-1-:RxRowW]),
        .wdata_i(wr_data_i),
        .re_i   (rd_valid_i),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
    end else if (rd_valid_i) begin
      rotate_q <= RxBankW'(rd_line_i);
    end
  end

  // lane i of the word is line (read line + i)
  always_comb begin
    for (int unsigned i = 0; i < RxBanks; i++) begin
      rd_data_o[i*PlaneW+:PlaneW] = bank_rdata[RxBankW'(rotate_q+RxBankW'(i))];
    end
  end

  `LUG_ASSERT_KNOWN(control_known, {alloc_i, wr_valid_i, rel_a_valid_i, rel_b_valid_i,
                                    fate_valid_i, free_valid_i, rd_valid_i})
  `LUG_ASSERT(used_in_range, 32'(used_q) <= RxBufLines)
  `LUG_ASSERT(credit_in_range, 32'(credit_q) <= RxBufLines)
  `LUG_ASSERT(alloc_nonzero, !alloc_i || alloc_lines_i != '0)
  `LUG_ASSERT(rel_a_pending, !rel_a_valid_i || fate_q[rel_a_slot_i] == FatePending)
  `LUG_ASSERT(rel_b_pending, !rel_b_valid_i || fate_q[rel_b_slot_i] == FatePending)
  `LUG_ASSERT(fate_pending, !fate_valid_i || fate_q[fate_slot_i] == FatePending)
  `LUG_ASSERT(fates_distinct_ab, !(rel_a_valid_i && rel_b_valid_i && rel_a_slot_i == rel_b_slot_i))
  `LUG_ASSERT(fates_distinct_a, !(rel_a_valid_i && fate_valid_i && rel_a_slot_i == fate_slot_i))
  `LUG_ASSERT(fates_distinct_b, !(rel_b_valid_i && fate_valid_i && rel_b_slot_i == fate_slot_i))
  `LUG_ASSERT(write_owned, !wr_valid_i || used_q != '0)

endmodule
