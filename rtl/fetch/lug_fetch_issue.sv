`include "lug_assert.svh"

module lug_fetch_issue
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  tx_cmd_t cmd_i,

    output logic    fr_cmd_valid_o,
    input  logic    fr_cmd_ready_i,
    output tx_cmd_t fr_cmd_o,

    output logic [ HostIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,

    output logic       alloc_valid_o,
    output tag_alloc_t alloc_o,

    input logic            release_valid_i,
    input logic [TagW-1:0] release_tag_i,

    output logic command_done_o,
    output logic burst_done_o
);

  localparam int unsigned CmdW = $bits(tx_cmd_t);

  // command being split; the next burst's length and whether it is the last are kept ready,
  // so the address step needs no add of the length
  logic [QpW-1:0] cur_qp_q;
  logic cur_valid_q;
  logic [PageNumW-1:0] page_q;
  logic [PageLineW-1:0] offset_q;
  logic [LineW:0] left_q;
  logic [LineW-1:0] line_q;
  logic [BurstW-1:0] beats_q;
  logic last_burst_q;

  // command queue
  logic in_valid;
  logic in_ready;
  tx_cmd_t in_cmd;

  lug_fifo #(
      .Depth(2),
      .Width(CmdW)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(cmd_valid_i),
      .push_ready_o(cmd_ready_o),
      .push_data_i (cmd_i),
      .pop_valid_o (in_valid),
      .pop_ready_i (in_ready),
      .pop_data_o  (in_cmd),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // forwarded commands, from registers
  logic out_push;
  logic out_ready;

  lug_skid #(
      .Width(CmdW)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (in_cmd),
      .out_valid_o(fr_cmd_valid_o),
      .out_ready_i(fr_cmd_ready_i),
      .out_data_o (fr_cmd_o)
  );

  logic in_reads;

  assign in_reads = (in_cmd.kind == CmdData || in_cmd.kind == CmdRtx) && !in_cmd.resident &&
      !in_cmd.no_path && in_cmd.lines != '0;

  // free read tags
  logic [ReadTags-1:0] tag_free_q;
  logic tag_found;
  logic [TagW-1:0] tag;

  lug_lowest_set #(
      .Width(ReadTags)
  ) u_tag_pick (
      .in_i   (tag_free_q),
      .found_o(tag_found),
      .idx_o  (tag)
  );

  // Bursts are issued no faster than the read data channel returns their beats. With a host of
  // fixed latency the bursts then come due one after another and return in the order asked,
  // where a faster issue lets them queue in the host and return in any order across IDs, which
  // stalls the framer on the oldest packet while the ring fills with later ones.
  logic [BurstW-1:0] pace_q;

  // next burst, cut at the page end
  logic ar_free;
  logic issue;
  logic finish;

  assign ar_free = !m_axi_arvalid_o || m_axi_arready_i;
  assign issue   = cur_valid_q && left_q != '0 && ar_free && pace_q == '0 && tag_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pace_q <= '0;
    end else if (issue) begin
      pace_q <= beats_q - 1'b1;
    end else if (pace_q != '0) begin
      pace_q <= pace_q - 1'b1;
    end
  end

  // A command goes on to the framer as it is taken, ahead of its bursts, so the framer's plane
  // backlog counts it while the pacing holds its reads. The framer waits for the lines anyway.
  assign finish   = cur_valid_q && (left_q == '0 || (issue && last_burst_q));
  assign in_ready = (!cur_valid_q || finish) && out_ready;
  assign out_push = in_valid && in_ready;

  // first burst of a new command
  logic [PageLineW-1:0] in_offset;
  logic [BurstW-1:0] in_page_left;
  logic [LineW:0] in_lines;
  logic in_last;

  assign in_offset = in_cmd.local_addr[PageLineW+DpByteW-1:DpByteW];
  assign in_page_left = BurstW'(PageLines) - BurstW'(in_offset);
  assign in_lines = in_reads ? in_cmd.lines : '0;
  assign in_last = in_lines <= (LineW + 1)'(in_page_left);

  // later bursts start on a page
  logic [LineW:0] next_left;
  logic next_last;

  assign next_left = left_q - (LineW + 1)'(beats_q);
  assign next_last = next_left <= (LineW + 1)'(PageLines);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      left_q      <= '0;
    end else if (in_ready) begin
      cur_valid_q <= in_valid;
      left_q      <= in_valid ? in_lines : '0;
    end else if (issue) begin
      left_q <= next_left;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_ready && in_valid) begin
      cur_qp_q     <= in_cmd.qp;
      page_q       <= in_cmd.local_addr[AxiAddrW-1:PageByteW];
      offset_q     <= in_offset;
      line_q       <= in_cmd.line;
      last_burst_q <= in_last;
      beats_q      <= in_last ? BurstW'(in_lines) : in_page_left;
    end else if (issue) begin
      page_q       <= page_q + 1'b1;
      offset_q     <= '0;
      line_q       <= line_q + LineW'(beats_q);
      last_burst_q <= next_last;
      beats_q      <= next_last ? BurstW'(next_left) : BurstW'(PageLines);
    end
  end

  // read address register
  logic ar_valid_q;
  logic [TagW-1:0] ar_tag_q;
  logic [PageNumW-1:0] ar_page_q;
  logic [PageLineW-1:0] ar_offset_q;
  logic [7:0] ar_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
    end else if (m_axi_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_tag_q    <= tag;
      ar_page_q   <= page_q;
      ar_offset_q <= offset_q;
      ar_len_q    <= 8'(beats_q - 1'b1);
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o = HostIdW'(ar_tag_q);
  assign m_axi_araddr_o = {ar_page_q, ar_offset_q, DpByteW'(0)};
  assign m_axi_arlen_o = ar_len_q;
  assign m_axi_arsize_o = ArSize;
  assign m_axi_arburst_o = ArBurstIncr;
  assign m_axi_arcache_o = ArCache;
  assign m_axi_arprot_o = ArProt;

  // tag bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_free_q <= '1;
    end else begin
      if (issue) begin
        tag_free_q[tag] <= 1'b0;
      end
      if (release_valid_i) begin
        tag_free_q[release_tag_i] <= 1'b1;
      end
    end
  end

  assign alloc_valid_o  = issue;
  assign alloc_o.tag    = tag;
  assign alloc_o.line   = line_q;
  assign alloc_o.qp     = cur_qp_q;

  assign command_done_o = out_push;
  assign burst_done_o   = issue;

  `LUG_ASSERT_HANDSHAKE(ar_hold, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                    m_axi_arlen_o})
  `LUG_ASSERT_HANDSHAKE(fr_cmd_hold, fr_cmd_valid_o, fr_cmd_ready_i, fr_cmd_o)
  `LUG_ASSERT(release_of_busy_tag, !release_valid_i || !tag_free_q[release_tag_i])
  `LUG_ASSERT(release_not_issued, !(release_valid_i && issue && release_tag_i == tag))
  `LUG_ASSERT(burst_in_page, !issue || 32'(offset_q) + 32'(beats_q) <= PageLines)
  `LUG_ASSERT(burst_not_empty, !issue || beats_q != '0)
  `LUG_ASSERT(burst_within_left, !issue || 32'(beats_q) <= 32'(left_q))
  `LUG_ASSERT(last_burst_takes_rest, !issue || last_burst_q == (32'(beats_q) == 32'(left_q)))
  `LUG_ASSERT(lines_fit_buffer, !(in_valid && in_reads) || 32'(in_cmd.lines) <= PbufLines)
  `LUG_ASSERT_KNOWN(ar_valid_known, m_axi_arvalid_o)
  `LUG_ASSERT(issue_paced, !issue || pace_q == '0)

endmodule
