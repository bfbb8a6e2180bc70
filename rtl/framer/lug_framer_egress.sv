`include "lug_assert.svh"

// A frame whose first beat has reached the port is finished under the MAC's
// handshake even if the plane goes down meanwhile.
module lug_framer_egress
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_framer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic plane_up_i,

    input logic         line_valid_i,
    input egress_line_t line_i,

    input logic        ctrl_valid_i,
    input ctrl_frame_t ctrl_i,

    input logic        icrc_valid_i,
    input logic [31:0] icrc_i,

    output logic [    PlaneW-1:0] tx_tdata_o,
    output logic [PlaneKeepW-1:0] tx_tkeep_o,
    output logic                  tx_tlast_o,
    output logic                  tx_tvalid_o,
    input  logic                  tx_tready_i,

    output logic line_pop_o,
    output logic ctrl_pop_o,

    output plane_stats_t stats_o
);

  // queues
  logic line_ready;
  logic line_head_valid;
  logic line_pop;
  egress_line_t line_head;
  logic [EgressCountW-1:0] line_count;

  lug_fifo_ram #(
      .Depth(EgressLines),
      .Width($bits(egress_line_t))
  ) u_line_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(line_valid_i),
      .push_ready_o(line_ready),
      .push_data_i (line_i),
      .pop_valid_o (line_head_valid),
      .pop_ready_i (line_pop),
      .pop_data_o  (line_head),
      .count_o     (line_count)
  );

  logic ctrl_ready;
  logic ctrl_head_valid;
  logic ctrl_pop;
  ctrl_frame_t ctrl_head;
  logic icrc_ready;
  logic icrc_head_valid;
  logic [31:0] icrc_head;

  lug_fifo #(
      .Depth(CtrlQueueDepth),
      .Width($bits(ctrl_frame_t))
  ) u_ctrl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(ctrl_valid_i),
      .push_ready_o(ctrl_ready),
      .push_data_i (ctrl_i),
      .pop_valid_o (ctrl_head_valid),
      .pop_ready_i (ctrl_pop),
      .pop_data_o  (ctrl_head),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lug_fifo #(
      .Depth(CtrlQueueDepth),
      .Width(32)
  ) u_icrc_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(icrc_valid_i),
      .push_ready_o(icrc_ready),
      .push_data_i (icrc_i),
      .pop_valid_o (icrc_head_valid),
      .pop_ready_i (ctrl_pop),
      .pop_data_o  (icrc_head),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // whole data frames queued
  logic [EgressCountW-1:0] whole_q;
  logic ctrl_avail;
  logic data_avail;

  assign ctrl_avail = ctrl_head_valid && icrc_head_valid;

  // A frame counts as whole in the cycle its last line is pushed, since its first line is
  // already at the head. A resident retransmit starts with its first line, because its lines
  // are read one per cycle without waiting on the host and so outrun the plane.
  assign data_avail = whole_q != '0 || (line_valid_i && line_i.last) ||
      (line_head_valid && line_head.resident);

  // frame selection, held once its first beat is taken. A queued control frame
  // wins the boundary even while its ICRC is still on the way, and waits.
  egress_mode_e mode_q;
  egress_mode_e mode;
  logic [CtrlSubIdxW-1:0] sub_q;

  always_comb begin
    mode = mode_q;
    if (mode_q == ModeIdle && plane_up_i) begin
      if (ctrl_head_valid) begin
        mode = ModeCtrl;
      end else if (data_avail) begin
        mode = ModeData;
      end
    end
  end

  // data line slice
  logic [LineBytesW:0] line_left;
  logic [PlaneByteW:0] data_bytes;
  logic data_line_end;
  logic [PlaneW-1:0] data_slice;

  assign line_left = (LineBytesW + 1)'(line_head.bytes) -
      (LineBytesW + 1)'({sub_q[SubIdxW-1:0], PlaneByteW'(0)});
  assign data_bytes = line_left > (LineBytesW + 1)'(PlaneBytes) ? (PlaneByteW + 1)'(PlaneBytes) :
      (PlaneByteW + 1)'(line_left);
  assign data_line_end = line_left <= (LineBytesW + 1)'(PlaneBytes);
  assign data_slice = line_head.data[sub_q[SubIdxW-1:0]*PlaneW+:PlaneW];

  // control slice with the ICRC laid over its bytes
  logic [CtrlFrameW-1:0] ctrl_word;
  logic [CtrlLenW:0] ctrl_left;
  logic [PlaneByteW:0] ctrl_bytes;
  logic ctrl_end;

  always_comb begin
    ctrl_word = ctrl_head.data;
    for (int unsigned i = 0; i < CtrlFrameBytes; i++) begin
      for (int unsigned m = 0; m < IcrcBytes; m++) begin
        if (CtrlLenW'(i + IcrcBytes - m) == ctrl_head.len) begin
          ctrl_word[8*i+:8] = icrc_head[8*m+:8];
        end
      end
    end
  end

  assign ctrl_left = (CtrlLenW + 1)'(ctrl_head.len) - (CtrlLenW + 1)'({sub_q, PlaneByteW'(0)});
  assign ctrl_bytes = ctrl_left > (CtrlLenW + 1)'(PlaneBytes) ? (PlaneByteW + 1)'(PlaneBytes) :
      (PlaneByteW + 1)'(ctrl_left);
  assign ctrl_end = ctrl_left <= (CtrlLenW + 1)'(PlaneBytes);

  // plane output
  plane_beat_t out_beat;
  logic out_valid;
  logic out_ready;
  logic [PlaneByteW:0] beat_bytes;
  logic beat_take;
  logic frame_end;
  logic frame_first;

  always_comb begin
    out_valid = 1'b0;
    out_beat.data = data_slice;
    out_beat.last = 1'b0;
    beat_bytes = data_bytes;
    if (mode == ModeData) begin
      out_valid = line_head_valid;
      out_beat.last = data_line_end && line_head.last;
    end else if (mode == ModeCtrl) begin
      out_valid = ctrl_avail;
      out_beat.data = ctrl_word[sub_q*PlaneW+:PlaneW];
      out_beat.last = ctrl_end;
      beat_bytes = ctrl_bytes;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < PlaneKeepW; j++) begin
      out_beat.keep[j] = (PlaneByteW + 1)'(j) < beat_bytes;
    end
  end

  assign beat_take = out_valid && out_ready;
  assign frame_end = beat_take && out_beat.last;
  assign frame_first = beat_take && mode_q == ModeIdle;

  // port register and one spare entry, so every tx_* output comes from a register
  logic port_valid_q;
  plane_beat_t port_beat_q;
  logic spare_valid_q;
  logic spare_first_q;
  plane_beat_t spare_beat_q;
  logic out_ready_q;
  logic port_free;
  logic withdraw;
  logic withdraw_q;

  // A frame whose first beat is still in the spare entry has not reached the port, so it is
  // taken back when the link goes down and then dropped like any queued frame.
  assign withdraw = spare_valid_q && spare_first_q && !plane_up_i;
  assign port_free = tx_tready_i || !port_valid_q;
  assign out_ready = out_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      spare_first_q <= 1'b0;
      out_ready_q   <= 1'b0;
      withdraw_q    <= 1'b0;
    end else begin
      if (port_free) begin
        port_valid_q  <= (spare_valid_q && !withdraw) || beat_take;
        spare_valid_q <= 1'b0;
        out_ready_q   <= 1'b1;
      end else if (beat_take) begin
        spare_valid_q <= 1'b1;
        spare_first_q <= frame_first;
        out_ready_q   <= 1'b0;
      end else begin
        spare_valid_q <= spare_valid_q && !withdraw;
        out_ready_q   <= !spare_valid_q || withdraw;
      end
      withdraw_q <= withdraw;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_free) begin
      port_beat_q <= spare_valid_q ? spare_beat_q : out_beat;
    end
    if (!port_free && beat_take) begin
      spare_beat_q <= out_beat;
    end
  end

  assign tx_tvalid_o = port_valid_q;
  assign tx_tdata_o  = port_beat_q.data;
  assign tx_tkeep_o  = port_beat_q.keep;
  assign tx_tlast_o  = port_beat_q.last;

  // drops while the plane is down
  logic drop_ctrl;
  logic drop_line;

  assign drop_ctrl = mode_q == ModeIdle && !plane_up_i && ctrl_avail;
  assign drop_line = (mode_q == ModeDrop || (mode_q == ModeIdle && !plane_up_i && !ctrl_head_valid))
      && line_head_valid;

  assign line_pop = (mode == ModeData && beat_take && data_line_end) || drop_line;
  assign ctrl_pop = (mode == ModeCtrl && frame_end) || drop_ctrl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModeIdle;
      sub_q  <= '0;
    end else begin
      if (withdraw) begin
        mode_q <= ModeIdle;
      end else if (frame_end) begin
        mode_q <= ModeIdle;
      end else if (beat_take) begin
        mode_q <= mode;
      end else if (drop_line) begin
        mode_q <= line_head.last ? ModeIdle : ModeDrop;
      end
      if (withdraw) begin
        sub_q <= '0;
      end else if (beat_take) begin
        sub_q <= (mode == ModeData ? data_line_end : ctrl_end) ? '0 : sub_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_q <= '0;
    end else begin
      whole_q <= whole_q + EgressCountW'(line_valid_i && line_i.last) -
          EgressCountW'(line_pop && line_head.last);
    end
  end

  // credit returns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_pop_o <= 1'b0;
      ctrl_pop_o <= 1'b0;
    end else begin
      line_pop_o <= line_pop;
      ctrl_pop_o <= ctrl_pop;
    end
  end

  // statistics, less the first beat of a frame taken back
  plane_stats_t stats_q;
  logic signed [PlaneByteW+1:0] bytes_delta;

  assign bytes_delta = (beat_take ? (PlaneByteW + 2)'(beat_bytes) : '0) -
      (withdraw_q ? (PlaneByteW + 2)'(PlaneBytes) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_q <= '0;
    end else begin
      stats_q.data_frames <= stats_q.data_frames + 64'(frame_end && mode == ModeData);
      stats_q.ctrl_frames <= stats_q.ctrl_frames + 64'(frame_end && mode == ModeCtrl);
      stats_q.bytes <= stats_q.bytes + 64'(bytes_delta);
      stats_q.drops <= stats_q.drops + 64'(drop_ctrl || (drop_line && line_head.last));
    end
  end

  assign stats_o = stats_q;

  `LUG_ASSERT_HANDSHAKE(tx_hold, tx_tvalid_o, tx_tready_i, {tx_tdata_o, tx_tkeep_o, tx_tlast_o})
  `LUG_ASSERT(line_push_room, !line_valid_i || line_ready)
  `LUG_ASSERT(ctrl_push_room, !ctrl_valid_i || ctrl_ready)
  `LUG_ASSERT(icrc_push_room, !icrc_valid_i || icrc_ready)
  `LUG_ASSERT(icrc_follows_frame, !icrc_head_valid || ctrl_head_valid)
  `LUG_ASSERT(whole_in_range, 32'(whole_q) <= 32'(line_count))
  `LUG_ASSERT(no_gap_in_frame, mode_q != ModeData || line_head_valid)
  `LUG_ASSERT(spare_only_when_stalled, !spare_valid_q || port_valid_q)
  `LUG_ASSERT(first_beat_whole, !frame_first || (!out_beat.last && out_beat.keep == '1))
  `LUG_ASSERT(withdraw_only_first, !withdraw || mode_q != ModeDrop)
  `LUG_ASSERT(line_not_empty, !line_head_valid || line_head.bytes != '0)
  `LUG_ASSERT(
      ctrl_len_range,
      !ctrl_head_valid || (ctrl_head.len > CtrlLenW'(CtrlHdrBytes + IcrcBytes) && 32'(ctrl_head.len) <= CtrlFrameBytes))
  `LUG_ASSERT_KNOWN(tvalid_known, out_valid)
  `LUG_ASSERT(ctrl_first, !(mode_q == ModeIdle && mode == ModeData && ctrl_head_valid))
  `LUG_COVER(ctrl_waits_icrc, mode == ModeCtrl && !ctrl_avail)
  `LUG_COVER(ctrl_between_data, $past(frame_end && mode == ModeData) && mode == ModeCtrl)
  `LUG_COVER(drop_data_frame, drop_line && line_head.last)
  `LUG_COVER(first_beat_withdrawn, withdraw)

endmodule
