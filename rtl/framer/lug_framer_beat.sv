`include "lug_assert.svh"

// The ICRC is laid over its four bytes after a delay line as long as the CRC
// engine, so no beat waits for it.
module lug_framer_beat
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_framer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       desc_valid_i,
    output logic       desc_pop_o,
    input  beat_desc_t desc_i,

    input  logic [LineCountW-1:0]          line_count_i,
    input  logic [           1:0][DpW-1:0] line_head_i,
    output logic [           1:0]          line_pop_o,

    input logic [NumPlanes-1:0] egress_pop_i,

    output logic                         out_valid_o,
    output logic         [PlaneIdxW-1:0] out_plane_o,
    output egress_line_t                 out_line_o,

    output logic emit_o,
    output logic frame_ready_o,
    output logic lines_short_o
);

  localparam int unsigned CrcExcessW = $clog2(DpBytes);
  localparam int unsigned CrcLatency = 3 + (CrcExcessW + 1) / 2;
  localparam int unsigned DelayDepth = 8;
  localparam int unsigned DelayPtrW = $clog2(DelayDepth);
  localparam int unsigned KkW = BeatIdxW + 1;
  localparam int unsigned RemW = FrameLenW + 2;
  localparam int unsigned MaskBeats = (IcrcMaskBytes + DpBytes - 1) / DpBytes;

  beat_desc_t desc;
  assign desc = desc_i;

  // egress room per plane
  logic [NumPlanes-1:0][EgressCountW-1:0] credit_q;

  // position of this beat
  logic [BeatIdxW-1:0] beat_q;
  logic [KkW-1:0] kk;
  logic cur_exists;
  logic prev_exists;
  logic prime;
  logic [1:0] need;
  logic first_waits;
  logic lines_ok;
  logic credit_ok;
  logic emit;
  logic last_beat;

  assign kk = KkW'(beat_q) + KkW'(desc.lead);
  assign cur_exists = kk >= KkW'(1) && (LineW + 1)'(kk) <= desc.lines;
  assign prev_exists = kk >= KkW'(2) && (LineW + 1)'(kk) <= desc.lines + 1'b1;
  assign prime = desc.lead == 2'd2 && beat_q == '0 && desc.lines != '0;
  assign need = 2'(prime) + 2'(cur_exists);

  // The first beat of a resident retransmit waits for the packet's first line even when it is all
  // header (lead 0), because its plane starts the frame at once and would run dry behind it.
  assign first_waits = desc.resident && beat_q == '0 && desc.lines != '0 && line_count_i == '0;
  assign lines_ok = line_count_i >= LineCountW'(need) && !first_waits;
  assign credit_ok = credit_q[desc.plane[PlaneSelW-1:0]] != '0;
  assign emit = desc_valid_i && lines_ok && credit_ok;
  assign last_beat = beat_q == desc.last_beat;

  assign desc_pop_o = emit && last_beat;
  assign line_pop_o = emit ? need : 2'd0;

  // lane masks
  logic [DpBytes-1:0] high_lanes;
  logic [DpBytes-1:0] hdr_lanes;
  logic [DpBytes-1:0] keep_lanes;
  logic signed [RemW-1:0] hdr_left;
  logic signed [RemW-1:0] data_left;

  assign hdr_left  = RemW'(desc.hdr_len) - RemW'({beat_q, DpByteW'(0)});
  assign data_left = RemW'(desc.data_end) - RemW'({beat_q, DpByteW'(0)});

  always_comb begin
    for (int unsigned j = 0; j < DpBytes; j++) begin
      high_lanes[j] = j >= 32'(desc.rot);
      hdr_lanes[j]  = beat_q < BeatIdxW'(HdrBeats) && $signed(RemW'(j)) < hdr_left;
      keep_lanes[j] = $signed(RemW'(j)) < data_left;
    end
  end

  // beat assembly
  logic [DpW-1:0] cur_line;
  logic [DpW-1:0] prev_line;
  logic [DpW-1:0] carry_q;
  logic [DpW-1:0] hdr_beat;
  logic [DpW-1:0] beat_d;

  assign cur_line  = prime ? line_head_i[1] : line_head_i[0];
  assign prev_line = prime ? line_head_i[0] : carry_q;

  logic [HdrLaneW-1:0] hdr_wide;

  assign hdr_wide = HdrLaneW'(desc.hdr);

  if (HdrBeats > 1) begin : g_hdr_two
    assign hdr_beat = beat_q == '0 ? hdr_wide[0+:DpW] : hdr_wide[DpW+:DpW];
  end else begin : g_hdr_one
    assign hdr_beat = hdr_wide[0+:DpW];
  end

  always_comb begin
    for (int unsigned j = 0; j < DpBytes; j++) begin
      if (hdr_lanes[j]) begin
        beat_d[8*j+:8] = hdr_beat[8*j+:8];
      end else if (!keep_lanes[j]) begin
        beat_d[8*j+:8] = '0;
      end else if (high_lanes[j]) begin
        beat_d[8*j+:8] = cur_exists ? cur_line[8*j+:8] : '0;
      end else begin
        beat_d[8*j+:8] = prev_exists ? prev_line[8*j+:8] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (emit) begin
      beat_q <= last_beat ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit && cur_exists) begin
      carry_q <= cur_line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumPlanes; p++) begin
        credit_q[p] <= EgressCountW'(EgressLines);
      end
    end else begin
      for (int unsigned p = 0; p < NumPlanes; p++) begin
        credit_q[p] <= credit_q[p] - EgressCountW'(emit && desc.plane == PlaneIdxW'(p)) +
            EgressCountW'(egress_pop_i[p]);
      end
    end
  end

  // stage 1: assembled beat
  logic s1_valid_q;
  logic [DpW-1:0] s1_data_q;
  beat_meta_t s1_meta_q;
  beat_meta_t meta_d;

  always_comb begin
    meta_d.plane       = desc.plane;
    meta_d.index       = beat_q > BeatIdxW'(2) ? 2'd3 : 2'(beat_q);
    meta_d.last        = last_beat;
    meta_d.bytes       = last_beat ? desc.last_bytes : LineBytesW'(DpBytes);
    meta_d.crc_valid   = beat_q <= desc.crc_last_beat;
    meta_d.crc_eop     = beat_q == desc.crc_last_beat;
    meta_d.icrc_here   = beat_q == desc.crc_last_beat;
    meta_d.icrc_next   = beat_q == desc.crc_last_beat + 1'b1;
    meta_d.icrc_offset = desc.crc_last_bytes;
    meta_d.resident    = desc.resident;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      s1_data_q <= beat_d;
      s1_meta_q <= meta_d;
    end
  end

  // ICRC engine, fed with the masked header bytes
  logic [DpW-1:0] crc_data;
  logic crc_done;
  logic [31:0] crc_value;

  always_comb begin
    crc_data = s1_data_q;
    for (int unsigned m = 0; m < MaskBeats; m++) begin
      if (32'(s1_meta_q.index) == m) begin
        crc_data = (s1_data_q & IcrcKeep[m*DpW+:DpW]) | IcrcSet[m*DpW+:DpW];
      end
    end
  end

  lug_crc32 #(
      .Bytes(DpBytes)
  ) u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(s1_valid_q && s1_meta_q.crc_valid),
      .sop_i  (s1_meta_q.index == 2'd0),
      .eop_i  (s1_meta_q.crc_eop),
      .data_i (crc_data),
      .bytes_i(s1_meta_q.crc_eop ? s1_meta_q.icrc_offset : LineBytesW'(DpBytes)),
      .done_o (crc_done),
      .crc_o  (crc_value)
  );

  // delay line on a small RAM, one write and one read every cycle
  logic [DelayPtrW-1:0] delay_ptr_q;
  logic [CrcLatency-1:0] delay_valid_q;
  delay_entry_t delay_in;
  delay_entry_t delay_out;

  assign delay_in.data = s1_data_q;
  assign delay_in.meta = s1_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_ptr_q   <= '0;
      delay_valid_q <= '0;
    end else begin
      delay_ptr_q   <= delay_ptr_q + 1'b1;
      delay_valid_q <= {delay_valid_q[CrcLatency-2:0], s1_valid_q};
    end
  end

  lug_ram_1r1w #(
      .Depth      (DelayDepth),
      .Width      ($bits(delay_entry_t)),
      .NoCollision(1'b1)
  ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .waddr_i(delay_ptr_q),
      .wdata_i(delay_in),
      .re_i   (1'b1),
      .raddr_i(delay_ptr_q - DelayPtrW'(CrcLatency - 1)),
      .rdata_o(delay_out)
  );

  // ICRC over its lanes, the tail of it in the extra beat when it spills
  logic [31:0] icrc_q;
  logic [31:0] icrc;
  logic [DpW-1:0] icrc_lanes;
  logic [LineBytesW:0] icrc_base;

  assign icrc = crc_done ? crc_value : icrc_q;
  assign icrc_base = delay_out.meta.icrc_next ?
      (LineBytesW + 1)'(delay_out.meta.icrc_offset) - (LineBytesW + 1)'(DpBytes) :
      (LineBytesW + 1)'(delay_out.meta.icrc_offset);

  always_ff @(posedge clk_i) begin
    if (crc_done) begin
      icrc_q <= crc_value;
    end
  end

  always_comb begin
    icrc_lanes = '0;
    for (int unsigned j = 0; j < DpBytes; j++) begin
      for (int unsigned m = 0; m < IcrcBytes; m++) begin
        if ((LineBytesW + 1)'(j) == icrc_base + (LineBytesW + 1)'(m)) begin
          icrc_lanes[8*j+:8] = icrc[8*m+:8];
        end
      end
    end
  end

  assign out_valid_o = delay_valid_q[CrcLatency-1];
  assign out_plane_o = delay_out.meta.plane;
  assign out_line_o.data = (delay_out.meta.icrc_here || delay_out.meta.icrc_next) ?
      delay_out.data | icrc_lanes : delay_out.data;
  assign out_line_o.last = delay_out.meta.last;
  assign out_line_o.bytes = delay_out.meta.bytes;
  assign out_line_o.resident = delay_out.meta.resident;

  // status
  assign emit_o = emit;
  assign frame_ready_o = desc_valid_i && lines_ok && credit_ok;
  assign lines_short_o = desc_valid_i && !lines_ok;

  `LUG_ASSERT(crc_in_step, crc_done == (out_valid_o && delay_out.meta.crc_eop))
  `LUG_ASSERT(beat_in_frame, !desc_valid_i || beat_q <= desc.last_beat)
  `LUG_ASSERT(last_beat_has_bytes, !desc_valid_i || desc.last_bytes != '0)
  `LUG_ASSERT(icrc_beat_order, !desc_valid_i || desc.crc_last_beat <= desc.last_beat)
  `LUG_ASSERT(frame_beats_in_range, !desc_valid_i || 32'(desc.last_beat) < MaxBeats)
  for (genvar p = 0; p < NumPlanes; p++) begin : g_credit_check
    `LUG_ASSERT(credit_range, 32'(credit_q[p]) <= EgressLines)
  end
  `LUG_COVER(prime_beat, emit && prime)
  `LUG_COVER(resident_header_waits, desc_valid_i && first_waits && need == 2'd0)
  `LUG_COVER(icrc_spills, out_valid_o && delay_out.meta.icrc_next)
  `LUG_COVER(frames_back_to_back, $past(emit && last_beat) && emit)

endmodule
