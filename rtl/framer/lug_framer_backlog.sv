`include "lug_assert.svh"

// The backlog of a plane counts the lines of every data frame from the cycle
// its command enters the framer until the line leaves the plane queue. The
// path manager picks the plane about as long before the egress as the host
// read takes, so the egress fill alone would steer it far too late.
module lug_framer_backlog
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_framer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      cmd_take_i,
    input cmd_kind_e                 cmd_kind_i,
    input logic                      cmd_no_path_i,
    input logic                      cmd_imm_i,
    input logic      [  PktLenW-1:0] cmd_len_i,
    input logic      [PlaneIdxW-1:0] cmd_plane_i,

    input logic [NumPlanes-1:0] egress_pop_i,
    input logic [NumPlanes-1:0] plane_up_i,
    input logic [          7:0] high_mark_i,

    output logic [NumPlanes-1:0] high_o
);

  localparam int unsigned UnitsPerLine = DpBytes / HighMarkUnit;
  localparam int unsigned UnitShift = $clog2(UnitsPerLine);
  localparam int unsigned FrameLinesW = BeatIdxW + 1;
  localparam int unsigned ExcessW = BacklogW + UnitShift + 1;

  // frame lines of the command
  logic counted;
  logic [HdrLenW-1:0] hdr_len;
  logic [FrameLenW-1:0] frame_end;

  assign counted = cmd_take_i && (cmd_kind_i == CmdData || cmd_kind_i == CmdRtx) && !cmd_no_path_i;
  assign hdr_len = cmd_imm_i ? HdrLenW'(HdrMaxBytes) : HdrLenW'(DataHdrTsBytes);
  assign frame_end = FrameLenW'(hdr_len) + FrameLenW'(cmd_len_i) + FrameLenW'(IcrcBytes - 1);

  logic add_valid_q;
  logic [PlaneIdxW-1:0] add_plane_q;
  logic [FrameLinesW-1:0] add_lines_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q <= 1'b0;
      add_plane_q <= '0;
      add_lines_q <= '0;
    end else begin
      add_valid_q <= counted;
      if (counted) begin
        add_plane_q <= cmd_plane_i;
        add_lines_q <= FrameLinesW'(frame_end >> DpByteW) + 1'b1;
      end
    end
  end

  // backlog per plane
  logic [NumPlanes-1:0][BacklogW-1:0] backlog_q;
  logic [NumPlanes-1:0][BacklogW-1:0] added;

  always_comb begin
    for (int unsigned p = 0; p < NumPlanes; p++) begin
      added[p] = (add_valid_q && add_plane_q == PlaneIdxW'(p)) ? BacklogW'(add_lines_q) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPlanes; p++) begin
        backlog_q[p] <= backlog_q[p] + added[p] - BacklogW'(egress_pop_i[p]);
      end
    end
  end

  // smallest backlog of the planes that are up
  logic [BacklogW-1:0] floor_d;
  logic [BacklogW-1:0] floor_q;
  logic floor_valid_q;

  always_comb begin
    floor_d = '1;
    for (int unsigned p = 0; p < NumPlanes; p++) begin
      if (plane_up_i[p] && backlog_q[p] < floor_d) begin
        floor_d = backlog_q[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
      floor_valid_q <= 1'b0;
    end else begin
      floor_q <= floor_d;
      floor_valid_q <= |plane_up_i;
    end
  end

  // a plane is high when it is ahead of the floor by more than the mark
  logic [NumPlanes-1:0][ExcessW-1:0] excess;

  always_comb begin
    for (int unsigned p = 0; p < NumPlanes; p++) begin
      excess[p] = (ExcessW'(backlog_q[p]) - ExcessW'(floor_q)) << UnitShift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_o <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPlanes; p++) begin
        high_o[p] <= floor_valid_q && backlog_q[p] > floor_q && excess[p] > ExcessW'(high_mark_i);
      end
    end
  end

  for (genvar p = 0; p < NumPlanes; p++) begin : g_check
    `LUG_ASSERT(backlog_no_underflow, !(backlog_q[p] == '0 && egress_pop_i[p] && added[p] == '0))
    `LUG_ASSERT(backlog_no_overflow, backlog_q[p] != '1)
  end
  `LUG_ASSERT(plane_in_range, !counted || 32'(cmd_plane_i) < NumPlanes)
  `LUG_COVER(plane_high, |high_o)

endmodule
