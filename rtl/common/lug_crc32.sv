`include "lug_assert.svh"

// The short last beat enters with its dead lanes as zeros, which runs the
// CRC Bytes - bytes_i bytes too far. The stages after the loop step it back
// with the inverse of the CRC shift, two bits of that count per stage.
module lug_crc32 #(
    parameter  int unsigned Bytes   = 128,
    localparam int unsigned BytesW  = $clog2(Bytes + 1),
    localparam int unsigned ExcessW = $clog2(Bytes),
    localparam int unsigned Stages  = (ExcessW + 1) / 2,
    // eop beat to done_o: 7 cycles for 128 bytes, 6 for 64 and 32
    localparam int unsigned Latency = 3 + Stages
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic               sop_i,
    input  logic               eop_i,
    input  logic [Bytes*8-1:0] data_i,
    input  logic [ BytesW-1:0] bytes_i,
    output logic               done_o,
    output logic [       31:0] crc_o
);

  localparam int unsigned Bits = Bytes * 8;
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupBits = Bits / Groups;
  localparam logic [31:0] Poly = 32'hEDB8_8320;
  localparam logic [31:0] Init = 32'hFFFF_FFFF;

  typedef logic [31:0][31:0] rows_t;

  // one zero bit through the reflected shift register, and its inverse
  function automatic logic [31:0] step(logic [31:0] state);
    return state[0] ? (state >> 1) ^ Poly : state >> 1;
  endfunction

  function automatic logic [31:0] unstep(logic [31:0] state);
    return ((state[31] ? state ^ Poly : state) << 1) | 32'(state[31]);
  endfunction

  // matrix rows of steps zero bits, forward or backward
  function automatic rows_t advance_rows(int unsigned steps, bit backward);
    rows_t rows;
    logic [31:0] state;
    rows = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      state = 32'(1) << i;
      for (int unsigned k = 0; k < steps; k++) begin
        state = backward ? unstep(state) : step(state);
      end
      for (int unsigned o = 0; o < 32; o++) begin
        rows[o][i] = state[o];
      end
    end
    return rows;
  endfunction

  // data bit j of a beat reaches the state as Poly advanced Bits-1-j bits
  function automatic logic [31:0][Bits-1:0] data_rows();
    logic [31:0][Bits-1:0] rows;
    logic [31:0] column;
    column = Poly;
    for (int j = Bits - 1; j >= 0; j--) begin
      for (int unsigned o = 0; o < 32; o++) begin
        rows[o][j] = column[o];
      end
      column = step(column);
    end
    return rows;
  endfunction

  function automatic logic [31:0] advance_init();
    logic [31:0] state;
    state = Init;
    for (int unsigned k = 0; k < Bits; k++) begin
      state = step(state);
    end
    return state;
  endfunction

  function automatic logic [31:0] apply(rows_t rows, logic [31:0] state);
    logic [31:0] result;
    for (int unsigned o = 0; o < 32; o++) begin
      result[o] = ^(rows[o] & state);
    end
    return result;
  endfunction

  localparam logic [31:0][Bits-1:0] DataRows = data_rows();
  localparam rows_t BeatRows = advance_rows(Bits, 1'b0);
  localparam logic [31:0] InitBeat = advance_init();

  // stage 1: lane mask and partial sums
  logic [Bits-1:0] lane_data;
  logic [Groups-1:0][31:0] part_d;
  logic [Groups-1:0][31:0] part_q;
  logic s1_valid_q;
  logic s1_sop_q;
  logic s1_eop_q;
  logic [ExcessW-1:0] s1_excess_q;

  for (genvar lane = 0; lane < Bytes; lane++) begin : g_lane
    assign lane_data[lane*8+:8] = (!eop_i || 32'(lane) < 32'(bytes_i)) ? data_i[lane*8+:8] : '0;
  end

  for (genvar g = 0; g < Groups; g++) begin : g_group
    for (genvar o = 0; o < 32; o++) begin : g_bit
      assign part_d[g][o] = ^(lane_data[g*GroupBits+:GroupBits] & DataRows[o][g*GroupBits+:GroupBits]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_sop_q    <= 1'b0;
      s1_eop_q    <= 1'b0;
      s1_excess_q <= '0;
    end else begin
      s1_valid_q <= valid_i;
      if (valid_i) begin
        s1_sop_q    <= sop_i;
        s1_eop_q    <= eop_i;
        s1_excess_q <= eop_i ? ExcessW'(Bytes - 32'(bytes_i)) : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      part_q <= part_d;
    end
  end

  // stage 2: beat sum
  logic [31:0] beat_d;
  logic [31:0] beat_q;
  logic s2_valid_q;
  logic s2_sop_q;
  logic s2_eop_q;
  logic [ExcessW-1:0] s2_excess_q;

  always_comb begin
    beat_d = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      beat_d ^= part_q[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_sop_q    <= 1'b0;
      s2_eop_q    <= 1'b0;
      s2_excess_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_sop_q    <= s1_sop_q;
        s2_eop_q    <= s1_eop_q;
        s2_excess_q <= s1_excess_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      beat_q <= beat_d;
    end
  end

  // stage 3: per-beat loop
  logic [31:0] state_q;
  logic [31:0] state_d;

  assign state_d = (s2_sop_q ? InitBeat : apply(BeatRows, state_q)) ^ beat_q;

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      state_q <= state_d;
    end
  end

  // stages 4 and on: undo the zero lanes
  localparam int unsigned PadW = 2 * Stages;

  logic [Stages:0] back_valid_q;
  logic [Stages:0][31:0] back_state_q;
  // each stage reads only its own two bits of the count
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Stages:0][PadW-1:0] back_excess_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_valid_q[0] <= 1'b0;
    end else begin
      back_valid_q[0] <= s2_valid_q && s2_eop_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_eop_q) begin
      back_state_q[0]  <= state_d;
      back_excess_q[0] <= PadW'(s2_excess_q);
    end
  end

  for (genvar k = 0; k < Stages; k++) begin : g_back
    localparam int unsigned Unit = 8 << (2 * k);
    localparam rows_t Back1 = advance_rows(Unit, 1'b1);
    localparam rows_t Back2 = advance_rows(2 * Unit, 1'b1);
    localparam rows_t Back3 = advance_rows(3 * Unit, 1'b1);

    logic [31:0] back_d;

    always_comb begin
      case (back_excess_q[k][2*k+:2])
        2'd1: back_d = apply(Back1, back_state_q[k]);
        2'd2: back_d = apply(Back2, back_state_q[k]);
        2'd3: back_d = apply(Back3, back_state_q[k]);
        default: back_d = back_state_q[k];
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        back_valid_q[k+1] <= 1'b0;
      end else begin
        back_valid_q[k+1] <= back_valid_q[k];
      end
    end

    always_ff @(posedge clk_i) begin
      if (back_valid_q[k]) begin
        back_state_q[k+1]  <= back_d;
        back_excess_q[k+1] <= back_excess_q[k];
      end
    end
  end

  assign done_o = back_valid_q[Stages];
  assign crc_o  = ~back_state_q[Stages];

  // frame order
  logic in_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
    end else if (valid_i) begin
      in_frame_q <= !eop_i;
    end
  end

  `LUG_ASSERT_KNOWN(control_known, valid_i)
  `LUG_ASSERT_KNOWN(beat_known, !valid_i || !$isunknown({sop_i, eop_i, bytes_i}))
  `LUG_ASSERT(sop_opens_frame, !valid_i || sop_i == !in_frame_q)
  `LUG_ASSERT(full_beat_before_eop, !valid_i || eop_i || 32'(bytes_i) == Bytes)
  `LUG_ASSERT(bytes_in_range, !valid_i || (bytes_i != '0 && 32'(bytes_i) <= Bytes))
  `LUG_ASSERT_KNOWN(crc_known, !done_o || !$isunknown(crc_o))
  `LUG_ASSERT(done_after_latency, done_o |-> $past(valid_i && eop_i, Latency))

endmodule
