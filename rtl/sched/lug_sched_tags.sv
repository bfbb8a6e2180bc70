`include "lug_assert.svh"

module lug_sched_tags
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            alloc_valid_i,
    input logic [PosW-1:0] alloc_pos_i,
    input logic [ LineW:0] alloc_lines_i,

    input logic      tag_valid_i,
    // the retransmit flag and the entry are for the tracker
    /* verilator lint_off UNUSEDSIGNAL */
    input line_tag_t tag_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic               look_valid_i,
    input  logic               look_load_i,
    input  logic [  LineW-1:0] look_line_i,
    input  logic [    QpW-1:0] look_qp_i,
    input  logic [   PsnW-1:0] look_psn_i,
    output logic               look_match_o,
    output logic [   LapW-1:0] look_lap_o
);

  localparam int unsigned OwnerW = QpW + PsnW;

  // line held by lap l of a position counter at (alloc lap, alloc line)
  function automatic logic [LapW-1:0] line_lap(input logic [PosW-1:0] alloc_pos,
                                               input logic [LineW-1:0] line);
    if (line < alloc_pos[LineW-1:0]) begin
      return alloc_pos[PosW-1:LineW];
    end
    return alloc_pos[PosW-1:LineW] - 1'b1;
  endfunction

  logic [PbufLines-1:0] valid_q;
  logic [PbufLines-1:0] clear_mask;
  logic [PbufLines-1:0] set_mask;

  // framer event, registered
  typedef struct packed {
    logic [LineW-1:0]   line;
    logic [LapW-1:0]    lap;
    logic [QpW-1:0]     qp;
    logic [PsnW-1:0]    psn;
  } owner_event_t;

  logic ev_valid_q;
  owner_event_t ev_q;
  logic ev_keep;
  logic [OwnerW-1:0] ev_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= tag_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_valid_i) begin
      ev_q <= '{line: tag_i.line, lap: tag_i.lap, qp: tag_i.qp, psn: tag_i.psn};
    end
  end

  // An event whose line has been allocated again since its commit belongs to lines that now
  // hold another packet, so it is dropped. The lap test is exact because the event trails the
  // read by fewer cycles than a lap of allocation takes.
  assign ev_keep = ev_valid_q && ev_q.lap == line_lap(alloc_pos_i, ev_q.line);
  assign ev_tag  = {ev_q.qp, ev_q.psn};

  // range clear of the lines a commit allocates
  for (genvar i = 0; i < PbufLines; i++) begin : g_clear
    logic [LineW-1:0] distance;
    assign distance = LineW'(i) - alloc_pos_i[LineW-1:0];
    assign clear_mask[i] = (LineW + 1)'(distance) < alloc_lines_i;
  end

  always_comb begin
    set_mask = '0;
    set_mask[ev_q.line] = ev_keep;
  end

  // a clear in the same cycle wins, since the allocation is the newer owner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q | set_mask) & ~(alloc_valid_i ? clear_mask : '0);
    end
  end

  logic [OwnerW-1:0] rdata;

  // Resident retransmits write tags at any line, possibly three in a row to one bank, which a
  // banked RAM cannot absorb, so the tags stay in register files at every depth.
  lug_ram_1r1w #(
      .Depth          (PbufLines),
      .Width          (OwnerW),
      .RegfileMaxDepth(PbufLines)
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ev_keep),
      .waddr_i(ev_q.line),
      .wdata_i(ev_tag),
      .re_i   (look_valid_i),
      .raddr_i(look_line_i),
      .rdata_o(rdata)
  );

  // look-up for the retransmit in the commit stage
  logic look_first_q;
  logic [LineW-1:0] look_line_q;
  logic [OwnerW-1:0] look_tag_q;
  logic fwd_q;
  logic [OwnerW-1:0] fwd_tag_q;
  logic same_q;
  logic same_now;
  logic [OwnerW-1:0] read_tag;
  logic write_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_first_q <= 1'b0;
      fwd_q <= 1'b0;
    end else begin
      look_first_q <= look_valid_i && look_load_i;
      fwd_q <= ev_keep && ev_q.line == look_line_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_tag_q <= ev_tag;
    if (look_valid_i && look_load_i) begin
      look_line_q <= look_line_i;
      look_tag_q  <= {look_qp_i, look_psn_i};
    end
  end

  // the word written in the read cycle comes from the write port, not the array
  assign read_tag  = fwd_q ? fwd_tag_q : rdata;
  assign write_hit = ev_keep && ev_q.line == look_line_q;

  always_comb begin
    same_now = same_q;
    if (look_first_q) begin
      same_now = read_tag == look_tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_q <= 1'b0;
    end else if (write_hit) begin
      same_q <= ev_tag == look_tag_q;
    end else begin
      same_q <= same_now;
    end
  end

  assign look_match_o = same_now && valid_q[look_line_q];
  assign look_lap_o   = line_lap(alloc_pos_i, look_line_q);

  // An event arrives a few cycles after the framer read the packet's last line, so the line
  // can have been allocated again at most once since the event's commit. A later event would
  // make the lap test alias.
  logic [LapW-1:0] ev_lag;

  assign ev_lag = line_lap(alloc_pos_i, ev_q.line) - ev_q.lap;

  `LUG_ASSERT(tag_line_in_range, !ev_valid_q || 32'(ev_q.line) < PbufLines)
  `LUG_ASSERT(look_line_in_range, !look_valid_i || 32'(look_line_i) < PbufLines)
  `LUG_ASSERT(alloc_fits_ring, !alloc_valid_i || 32'(alloc_lines_i) <= PbufLines)
  `LUG_ASSERT(tag_event_in_time, !ev_valid_q || ev_lag <= LapW'(1))
  `LUG_COVER(tag_written, ev_keep)
  `LUG_COVER(tag_dropped, ev_valid_q && !ev_keep)
  `LUG_COVER(tag_cleared_on_write, ev_keep && alloc_valid_i && clear_mask[ev_q.line])

endmodule
