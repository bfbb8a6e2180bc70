`include "lug_formal.svh"

// Bound into the scheduler's owner tags. A line's owner is the last framer
// report that carried the lap of the line's latest allocation. In the solver
// one free line is watched; in simulation every line is.
module lug_sched_tags_props
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 alloc_valid_i,
    input logic      [PosW-1:0] alloc_pos_i,
    input logic      [ LineW:0] alloc_lines_i,
    input logic                 tag_valid_i,
    input line_tag_t            tag_i,
    input logic                 look_valid_i,
    input logic                 look_load_i,
    input logic      [LineW-1:0] look_line_i,
    input logic      [  QpW-1:0] look_qp_i,
    input logic      [ PsnW-1:0] look_psn_i,
    input logic                 look_match_o,
    input logic      [ LapW-1:0] look_lap_o
);

  localparam int unsigned OwnerW = QpW + PsnW;
`ifdef FORMAL
  localparam int unsigned Models = 1;
`else
  localparam int unsigned Models = PbufLines;
`endif

  // ring position: every allocation starts where the last one ended
  logic pos_known_q;
  logic [PosW-1:0] pos_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_known_q <= 1'b0;
    end else begin
      pos_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    pos_next_q <= alloc_pos_i + (alloc_valid_i ? PosW'(alloc_lines_i) : '0);
  end

  `LUG_PROP_ASSUME(tags_env_pos_in_order, !pos_known_q || alloc_pos_i == pos_next_q)
  `LUG_PROP_ASSUME(tags_env_alloc_fits, !alloc_valid_i || 32'(alloc_lines_i) <= PbufLines)

  // report, registered as the unit registers it
  logic report_q;
  line_tag_t report_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= 1'b0;
    end else begin
      report_q <= tag_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    report_tag_q <= tag_i;
  end

  // look-up of the commit stage, from its load
  logic looked_q;
  logic [LineW-1:0] look_line_q;
  logic [OwnerW-1:0] look_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      looked_q <= 1'b0;
    end else if (look_valid_i && look_load_i) begin
      looked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_valid_i && look_load_i) begin
      look_line_q <= look_line_i;
      look_tag_q  <= {look_qp_i, look_psn_i};
    end
  end

`ifdef FORMAL
  // the watched line has no reset, so it starts free and never changes
  logic [LineW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  `LUG_PROP_ASSUME(tags_env_watch_in_ring, 32'(watch_q) < PbufLines)
`endif

  for (genvar m = 0; m < Models; m++) begin : g_line
    logic [LineW-1:0] line;
    logic [LineW-1:0] distance;
    logic covered;
    logic [PosW-1:0] taken_pos;
    logic seen_q;
    logic [LapW-1:0] lap_q;
    logic before_q;
    logic [LapW-1:0] lap_before_q;
    logic owned_q;
    logic [OwnerW-1:0] owner_q;

`ifdef FORMAL
    assign line = watch_q;
`else
    assign line = LineW'(m);
`endif

    // the allocation that covers the line and the position it takes there
    assign distance  = line - alloc_pos_i[LineW-1:0];
    assign covered   = alloc_valid_i && (LineW + 1)'(distance) < alloc_lines_i;
    assign taken_pos = alloc_pos_i + PosW'(distance);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q   <= 1'b0;
        before_q <= 1'b0;
      end else if (covered) begin
        seen_q   <= 1'b1;
        before_q <= seen_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (covered) begin
        lap_q <= taken_pos[PosW-1:LineW];
        lap_before_q <= lap_q;
      end
    end

    // a report names the current or the previous allocation of its line
    `LUG_PROP_ASSUME(tags_env_report_allocated,
                     !(tag_valid_i && tag_i.line == line) ||
                     (seen_q && tag_i.lap == lap_q) ||
                     (before_q && tag_i.lap == lap_before_q && !covered))

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owned_q <= 1'b0;
      end else if (covered) begin
        owned_q <= 1'b0;
      end else if (report_q && report_tag_q.line == line && seen_q &&
                   report_tag_q.lap == lap_q) begin
        owned_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!covered && report_q && report_tag_q.line == line && seen_q &&
          report_tag_q.lap == lap_q) begin
        owner_q <= {report_tag_q.qp, report_tag_q.psn};
      end
    end

    // a match means the looked-up packet still owns its line, and no other
    `LUG_PROP_ASSERT(tags_match_exact,
                     !(looked_q && look_line_q == line) ||
                     look_match_o == (owned_q && owner_q == look_tag_q))
    `LUG_PROP_ASSERT(tags_lap_current,
                     !(looked_q && look_line_q == line && seen_q) || look_lap_o == lap_q)
  end

endmodule
