`include "lug_assert.svh"

module lug_rx_parse
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;
#(
    parameter int unsigned Plane = 0
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic     [TsW-1:0] now_i,
    // only the codepoints are read
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t           glb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // taken beats of the plane
    input logic [    PlaneW-1:0] tdata_i,
    input logic [PlaneKeepW-1:0] tkeep_i,
    input logic                  tlast_i,
    input logic                  tuser_i,
    input logic                  tvalid_i,

    // receive buffer
    output logic                    alloc_o,
    output logic [RxLineCountW-1:0] alloc_lines_o,
    input  logic                    alloc_ok_i,
    input  logic [  RxBufLineW-1:0] alloc_line_i,
    input  logic [     LedgerW-1:0] alloc_slot_i,
    output logic                    wr_valid_o,
    output logic [  RxBufLineW-1:0] wr_line_o,
    output logic [      PlaneW-1:0] wr_data_o,
    output logic                    rel_a_valid_o,
    output logic [     LedgerW-1:0] rel_a_slot_o,
    output logic                    rel_b_valid_o,
    output logic [     LedgerW-1:0] rel_b_slot_o,

    // checked headers to the merge stage
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output rx_entry_t out_o,

    output rx_plane_evt_t evt_o
);

  localparam int unsigned BeatBytes = PlaneBytes;
  localparam int unsigned HdrBeats = 4;
  localparam int unsigned CrcLead = 6;
  localparam int unsigned TagDepth = 8;

  function automatic logic [7:0] beat_byte(input logic [PlaneW-1:0] beat, input int unsigned index);
    return beat[8*index+:8];
  endfunction

  // ICRC masks of the variant fields, by beat
  function automatic logic [PlaneW-1:0] icrc_mask(input logic [PlaneW-1:0] beat,
                                                  input logic [BeatW-1:0] index);
    logic [PlaneW-1:0] masked;
    masked = beat;
    if (index == BeatW'(0)) begin
      for (int unsigned i = 6; i < 14; i++) masked[8*i+:8] = 8'hFF;
      masked[8*14+:4] = 4'hF;
      for (int unsigned i = 15; i < 18; i++) masked[8*i+:8] = 8'hFF;
      masked[8*21+:8] = 8'hFF;
    end else if (index == BeatW'(1)) begin
      masked[8*28+:16] = 16'hFFFF;
    end else if (index == BeatW'(2)) begin
      masked[8*2+:8] = 8'hFF;
    end
    return masked;
  endfunction

  // beat position
  logic in_frame_q;
  logic [BeatW-1:0] beat_q;
  logic sop;
  logic eop;
  logic [BeatW-1:0] beat_idx;
  logic [PlaneW-1:0] data_m;
  logic [PlaneW-1:0] data_c;
  logic [5:0] beat_bytes;

  assign sop = tvalid_i && !in_frame_q;
  assign eop = tvalid_i && tlast_i;
  assign beat_idx = in_frame_q ? beat_q : '0;

  always_comb begin
    beat_bytes = '0;
    for (int unsigned i = 0; i < PlaneKeepW; i++) begin
      beat_bytes += 6'(tkeep_i[i]);
    end
    for (int unsigned i = 0; i < PlaneKeepW; i++) begin
      data_m[8*i+:8] = tkeep_i[i] ? tdata_i[8*i+:8] : 8'h00;
    end
  end

  assign data_c = icrc_mask(data_m, beat_idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      beat_q     <= '0;
    end else if (tvalid_i) begin
      in_frame_q <= !tlast_i;
      beat_q     <= (beat_idx == '1) ? beat_idx : beat_idx + 1'b1;
    end
  end

  // header beats and the previous beat
  logic [HdrBeats-1:0][PlaneW-1:0] hdr_q;
  logic [PlaneW-1:0] prev_q;
  logic [PlaneW-1:8*CrcLead] crc_prev_q;
  logic [TsW-1:0] sop_ts_q;

  always_ff @(posedge clk_i) begin
    if (tvalid_i) begin
      prev_q     <= data_m;
      crc_prev_q <= data_c[PlaneW-1:8*CrcLead];
      if (sop) begin
        hdr_q    <= '0;
        hdr_q[0] <= data_m;
        sop_ts_q <= now_i;
      end else if (beat_idx < BeatW'(HdrBeats)) begin
        hdr_q[beat_idx[1:0]] <= data_m;
      end
    end
  end

  // line allocation on beat 2, when the header stack length is known
  logic [15:0] early_ethertype;
  logic [3:0] early_version;
  logic [15:0] early_plen;
  logic [7:0] early_next;
  logic [DscpW-1:0] early_dscp;
  logic [15:0] early_udp_dst;
  logic [7:0] early_opcode;
  logic early_tsh;
  logic [5:0] early_ext;
  logic [15:0] early_min;
  logic [15:0] early_len;
  logic want_lines;
  logic at_alloc;

  assign early_ethertype = {beat_byte(hdr_q[0], 12), beat_byte(hdr_q[0], 13)};
  assign early_version = beat_byte(hdr_q[0], 14) [7:4];
  assign early_dscp = {beat_byte(hdr_q[0], 14) [3:0], beat_byte(hdr_q[0], 15) [7:6]};
  assign early_plen = {beat_byte(hdr_q[0], 18), beat_byte(hdr_q[0], 19)};
  assign early_next = beat_byte(hdr_q[0], 20);
  assign early_udp_dst = {beat_byte(hdr_q[1], 24), beat_byte(hdr_q[1], 25)};
  assign early_opcode = beat_byte(hdr_q[1], 30);
  assign early_tsh = beat_byte(data_m, 6) [5];
  assign early_ext = rx_ext_bytes(early_opcode, early_tsh);
  assign early_min = 16'(UdpBytes + BthBytes + IcrcBytes) + 16'(early_ext);
  assign early_len = early_plen - early_min;

  assign at_alloc = tvalid_i && in_frame_q && beat_q == BeatW'(2) && !tlast_i;
  assign want_lines = early_ethertype == EthTypeIpv6 && early_version == 4'd6 &&
      early_next == IpNextUdp && early_udp_dst == UdpPortRoce && rx_is_data(
      early_opcode
  ) && early_dscp != glb_i.dscp_trim && early_plen >= early_min && early_len != '0 &&
      32'(early_len) <= MaxMtu;
  assign alloc_o = at_alloc && want_lines;
  assign alloc_lines_o = RxLineCountW'((32'(early_len) + BeatBytes - 1) / BeatBytes);

  logic has_lines_q;
  logic no_buf_q;
  logic [RxBufLineW-1:0] line_q;
  logic [LedgerW-1:0] slot_q;
  logic [RxLineCountW-1:0] lines_q;
  logic [1:0] shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_lines_q <= 1'b0;
      no_buf_q    <= 1'b0;
    end else if (sop) begin
      has_lines_q <= 1'b0;
      no_buf_q    <= 1'b0;
    end else if (at_alloc) begin
      has_lines_q <= want_lines && alloc_ok_i;
      no_buf_q    <= want_lines && !alloc_ok_i;
    end
  end

  // the payload starts 2, 6, 10 or 14 bytes into beat 3
  always_ff @(posedge clk_i) begin
    if (at_alloc) begin
      line_q  <= alloc_line_i;
      slot_q  <= alloc_slot_i;
      lines_q <= alloc_lines_o;
      shift_q <= 2'((early_ext - 6'(MethBytes + RethBytes)) >> 2);
    end
  end

  // payload lines, realigned to start at byte 0 of the first line
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PlaneW-1:0] realign(input logic [2*PlaneW-1:0] pair,
                                                input logic [1:0] shift);
    case (shift)
      2'd0: return pair[8*2+:PlaneW];
      2'd1: return pair[8*6+:PlaneW];
      2'd2: return pair[8*10+:PlaneW];
      default: return pair[8*14+:PlaneW];
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [BeatW-1:0] line_idx;
  logic line_write;
  logic flush_d;
  logic flush_q;
  logic [RxBufLineW-1:0] flush_line_q;
  logic [PlaneW-1:0] flush_data_q;

  assign line_idx = beat_idx - BeatW'(HdrBeats);
  assign line_write = tvalid_i && has_lines_q && beat_idx >= BeatW'(HdrBeats) &&
      32'(line_idx) < 32'(lines_q);
  assign flush_d = eop && has_lines_q && beat_idx >= BeatW'(HdrBeats - 1) &&
      32'(beat_idx - BeatW'(HdrBeats - 1)) < 32'(lines_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush_d) begin
      flush_line_q <= line_q + RxBufLineW'(beat_idx - BeatW'(HdrBeats - 1));
      flush_data_q <= realign({{PlaneW{1'b0}}, data_m}, shift_q);
    end
  end

  assign wr_valid_o = line_write || flush_q;
  assign wr_line_o  = flush_q ? flush_line_q : line_q + RxBufLineW'(line_idx);
  assign wr_data_o  = flush_q ? flush_data_q : realign({data_m, prev_q}, shift_q);

  // ICRC stream: eight bytes of ones replace the Ethernet bytes 6 to 13, so the
  // stream is the frame from byte 6 on, one beat behind
  logic crc_valid_q;
  logic crc_sop_q;
  logic crc_eop_q;
  logic [PlaneW-1:0] crc_data_q;
  logic [5:0] crc_bytes_q;
  logic crc_flush_q;
  logic [PlaneW-1:0] crc_flush_data_q;
  logic [5:0] crc_flush_bytes_q;
  logic crc_feed;
  logic crc_short;
  logic crc_done;
  logic [31:0] crc_value;

  assign crc_feed  = tvalid_i && beat_idx != '0;
  assign crc_short = beat_bytes <= 6'(CrcLead + IcrcBytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_valid_q <= 1'b0;
      crc_flush_q <= 1'b0;
    end else begin
      crc_valid_q <= crc_feed || crc_flush_q;
      crc_flush_q <= crc_feed && eop && !crc_short;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crc_feed) begin
      crc_sop_q <= beat_idx == BeatW'(1);
      crc_eop_q <= eop && crc_short;
      crc_data_q <= {data_c[8*CrcLead-1:0], crc_prev_q};
      crc_bytes_q <= (eop && crc_short) ? beat_bytes + 6'(BeatBytes - CrcLead - IcrcBytes) :
          6'(BeatBytes);
    end else if (crc_flush_q) begin
      crc_sop_q   <= 1'b0;
      crc_eop_q   <= 1'b1;
      crc_data_q  <= crc_flush_data_q;
      crc_bytes_q <= crc_flush_bytes_q;
    end
    if (crc_feed && eop) begin
      crc_flush_data_q  <= {{(8 * CrcLead) {1'b0}}, data_c[PlaneW-1:8*CrcLead]};
      crc_flush_bytes_q <= beat_bytes - 6'(CrcLead + IcrcBytes);
    end
  end

  lug_crc32 #(
      .Bytes(BeatBytes)
  ) u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(crc_valid_q),
      .sop_i  (crc_sop_q),
      .eop_i  (crc_eop_q),
      .data_i (crc_data_q),
      .bytes_i(crc_bytes_q),
      .done_o (crc_done),
      .crc_o  (crc_value)
  );

  // frame end: inputs to the decision stage
  logic dec_valid_q;
  logic [FrameLenW-1:0] dec_len_q;
  logic dec_mac_err_q;
  logic dec_fed_q;
  logic [31:0] dec_icrc_q;
  logic dec_has_lines_q;
  logic dec_no_buf_q;
  logic [RxBufLineW-1:0] dec_line_q;
  logic [LedgerW-1:0] dec_slot_q;
  logic [TsW-1:0] dec_ts_q;
  logic [2*PlaneW-1:0] icrc_window;
  logic [31:0] icrc_at_end;

  assign icrc_window = {data_m, prev_q};

  // the ICRC ends at the last kept byte; only 0 to BeatBytes can occur
  always_comb begin
    icrc_at_end = '0;
    for (int unsigned b = 0; b <= BeatBytes; b++) begin
      if (32'(beat_bytes) == b) begin
        icrc_at_end = icrc_window[8*(BeatBytes-IcrcBytes+b)+:32];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= eop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (eop) begin
      dec_len_q       <= FrameLenW'(beat_idx) * FrameLenW'(BeatBytes) + FrameLenW'(beat_bytes);
      dec_mac_err_q   <= tuser_i;
      dec_fed_q       <= beat_idx != '0;
      dec_icrc_q      <= icrc_at_end;
      dec_has_lines_q <= has_lines_q;
      dec_no_buf_q    <= no_buf_q;
      dec_line_q      <= line_q;
      dec_slot_q      <= slot_q;
      dec_ts_q        <= sop ? now_i : sop_ts_q;
    end
  end

  // header fields, from the stored header beats
  function automatic logic [7:0] hdr_byte(input logic [HdrBeats-1:0][PlaneW-1:0] beats,
                                          input int unsigned index);
    return beats[index/BeatBytes][8*(index%BeatBytes)+:8];
  endfunction

  logic [15:0] ethertype;
  logic [3:0] version;
  logic [7:0] traffic_class;
  logic [15:0] plen;
  logic [7:0] next_hdr;
  logic [47:0] src_mac;
  logic [127:0] src_gid;
  logic [15:0] udp_src;
  logic [15:0] udp_dst;
  // the fixed BTH fields are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  bth_t bth;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0] ext_len;
  logic [ExtHdrW-1:0] ext;
  ep_op_e erth_op;
  logic is_data;
  logic roce_ok;
  logic [FrameLenW-1:0] hdr_end;
  logic [FrameLenW-1:0] expect_len;
  logic [15:0] min_plen;
  logic [15:0] pay_len;
  logic trimmed;
  dscp_class_e dclass;
  rx_dest_e dest;

  always_comb begin
    ethertype = {hdr_byte(hdr_q, 12), hdr_byte(hdr_q, 13)};
    version = hdr_byte(hdr_q, 14) [7:4];
    traffic_class = {hdr_byte(hdr_q, 14) [3:0], hdr_byte(hdr_q, 15) [7:4]};
    plen = {hdr_byte(hdr_q, 18), hdr_byte(hdr_q, 19)};
    next_hdr = hdr_byte(hdr_q, 20);
    for (int unsigned i = 0; i < 6; i++) src_mac[47-8*i-:8] = hdr_byte(hdr_q, 6 + i);
    for (int unsigned i = 0; i < 16; i++) src_gid[127-8*i-:8] = hdr_byte(hdr_q, 22 + i);
    udp_src = {hdr_byte(hdr_q, 54), hdr_byte(hdr_q, 55)};
    udp_dst = {hdr_byte(hdr_q, 56), hdr_byte(hdr_q, 57)};
    for (int unsigned i = 0; i < BthBytes; i++) begin
      bth[$bits(bth_t)-1-8*i-:8] = hdr_byte(hdr_q, BthOffset + i);
    end
    ext_len = rx_ext_bytes(bth.opcode, bth.tsh);
    for (int unsigned i = 0; i < ExtHdrBytes; i++) begin
      ext[ExtHdrW-1-8*i-:8] = (6'(i) < ext_len) ? hdr_byte(hdr_q, ExtOffset + i) : 8'h00;
    end
    erth_op = ep_op_e'(hdr_byte(hdr_q, ExtOffset));
  end

  assign is_data = rx_is_data(bth.opcode);
  assign roce_ok = ethertype == EthTypeIpv6 && version == 4'd6 && next_hdr == IpNextUdp &&
      udp_dst == UdpPortRoce && 32'(dec_len_q) >= RoceMinBytes;
  assign hdr_end = FrameLenW'(ExtOffset) + FrameLenW'(ext_len);
  assign expect_len = FrameLenW'(UdpOffset) + FrameLenW'(plen);
  assign min_plen = 16'(UdpBytes + BthBytes + IcrcBytes) + 16'(ext_len);
  assign pay_len = plen - min_plen;
  assign trimmed = traffic_class[7:2] == glb_i.dscp_trim || dec_len_q < expect_len;

  always_comb begin
    if (traffic_class[7:2] == glb_i.dscp_trim) dclass = ClassTrim;
    else if (traffic_class[7:2] == glb_i.dscp_rtx) dclass = ClassRtx;
    else if (traffic_class[7:2] == glb_i.dscp_ctrl) dclass = ClassCtrl;
    else dclass = ClassData;
  end

  always_comb begin
    case (bth.opcode)
      OpWrite, OpWriteImm: dest = DestDl;
      OpSack, OpNack: dest = DestTrk;
      OpRprobe: dest = DestFb;
      OpEpReq:
      dest = (erth_op == EpPathProbe) ? DestFb : (erth_op == EpPortStatus) ? DestPath : DestNone;
      OpEpReply: dest = DestPath;
      default: dest = DestNone;
    endcase
  end

  // decision, in the order of the drop reasons
  rx_stat_e drop_reason;
  logic drop;
  logic take_trimmed;
  logic queue_full;
  logic push;

  always_comb begin
    drop = 1'b1;
    take_trimmed = 1'b0;
    drop_reason = StatDropForm;
    if (dec_mac_err_q) begin
      drop_reason = StatDropMac;
    end else if (!roce_ok) begin
      drop_reason = StatDropForm;
    end else if (dest == DestNone) begin
      drop_reason = StatDropOpcode;
    end else if (plen < min_plen || (is_data && 32'(pay_len) > MaxMtu)) begin
      drop_reason = StatDropForm;
    end else if (trimmed) begin
      if (is_data && dec_len_q >= hdr_end) begin
        drop = 1'b0;
        take_trimmed = 1'b1;
      end else begin
        drop_reason = is_data ? StatDropForm : StatDropTrim;
      end
    end else if (dec_len_q > expect_len) begin
      drop_reason = StatDropForm;
    end else begin
      drop = 1'b0;
    end
  end

  // headers waiting for the ICRC result
  rx_entry_t [HdrQueueDepth-1:0] queue_q;
  logic [HdrQueueDepth-1:0] resolved_q;
  logic [HdrQueueDepth-1:0] icrc_ok_q;
  logic [HdrQueueW-1:0] head_q;
  logic [HdrQueueW-1:0] tail_q;
  logic [HdrQueueW:0] count_q;
  rx_entry_t entry;
  logic head_ready;
  logic head_bad;
  logic pop;

  assign queue_full = 32'(count_q) == HdrQueueDepth;
  assign push = dec_valid_q && !drop && !queue_full;

  always_comb begin
    entry = '0;
    entry.hdr.plane = PlaneIdxW'(Plane);
    entry.hdr.dclass = dclass;
    entry.hdr.ecn = traffic_class[1:0];
    entry.hdr.trimmed = take_trimmed;
    entry.hdr.no_buf = dec_no_buf_q && !take_trimmed;
    entry.hdr.opcode = bth.opcode;
    entry.hdr.psn = bth.psn;
    entry.hdr.rtx = bth.rtx;
    entry.hdr.tsh = bth.tsh;
    entry.hdr.ack_req = bth.ack_req;
    entry.hdr.ev = udp_src;
    entry.hdr.src_mac = src_mac;
    entry.hdr.src_gid = src_gid;
    entry.hdr.len = is_data ? PktLenW'(pay_len) : '0;
    entry.hdr.buf_line = dec_line_q;
    entry.hdr.arrival_ts = dec_ts_q;
    entry.hdr.ext = ext;
    entry.dest = dest;
    entry.needs_qp = bth.opcode != OpEpReq && bth.opcode != OpEpReply;
    entry.dest_qp = bth.dest_qp;
    entry.has_lines = dec_has_lines_q && !take_trimmed;
    entry.slot = dec_slot_q;
    entry.check_icrc = !take_trimmed;
    entry.icrc = dec_icrc_q;
  end

  // result tags, one per frame fed to the ICRC engine, in frame order
  logic tag_push;
  logic tag_push_ready;
  logic tag_valid;
  logic [HdrQueueW:0] tag;

  assign tag_push = dec_valid_q && dec_fed_q;

  lug_fifo #(
      .Depth(TagDepth),
      .Width(HdrQueueW + 1)
  ) u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(tag_push && tag_push_ready),
      .push_ready_o(tag_push_ready),
      .push_data_i ({push, tail_q}),
      .pop_valid_o (tag_valid),
      .pop_ready_i (crc_done),
      .pop_data_o  (tag),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // the head may leave in the cycle its ICRC result comes back
  logic result_now;

  assign result_now = crc_done && tag_valid && tag[HdrQueueW] && tag[HdrQueueW-1:0] == head_q;
  assign head_ready = count_q != '0 && (resolved_q[head_q] || result_now);
  assign head_bad = queue_q[head_q].check_icrc &&
      !(resolved_q[head_q] ? icrc_ok_q[head_q] : crc_value == queue_q[head_q].icrc);
  assign pop = head_ready && (head_bad || out_ready_i);
  assign out_valid_o = head_ready && !head_bad;
  assign out_o = queue_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      resolved_q <= '0;
    end else begin
      if (push) begin
        tail_q             <= tail_q + 1'b1;
        resolved_q[tail_q] <= 1'b0;
      end
      if (crc_done && tag_valid && tag[HdrQueueW]) begin
        resolved_q[tag[HdrQueueW-1:0]] <= 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (HdrQueueW + 1)'(push) - (HdrQueueW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= entry;
    end
    if (crc_done && tag_valid && tag[HdrQueueW]) begin
      icrc_ok_q[tag[HdrQueueW-1:0]] <= crc_value == queue_q[tag[HdrQueueW-1:0]].icrc;
    end
  end

  // lines of frames that are dropped or trimmed go back at once
  assign rel_a_valid_o = dec_valid_q && dec_has_lines_q && (drop || take_trimmed || queue_full);
  assign rel_a_slot_o  = dec_slot_q;
  assign rel_b_valid_o = pop && head_bad && queue_q[head_q].has_lines;
  assign rel_b_slot_o  = queue_q[head_q].slot;

  // statistics events
  always_comb begin
    evt_o = '0;
    if (dec_valid_q) begin
      evt_o.inc[StatFrames] = 1'b1;
      evt_o.bytes = dec_len_q;
      if (drop) begin
        evt_o.inc[drop_reason] = 1'b1;
      end else if (queue_full) begin
        evt_o.inc[StatDropQueue] = 1'b1;
      end else begin
        evt_o.inc[StatTrimmed] = take_trimmed;
        evt_o.inc[StatNoBuf]   = entry.hdr.no_buf;
      end
    end
    if (pop && head_bad) begin
      evt_o.inc[StatDropIcrc] = 1'b1;
    end
  end

  `LUG_ASSERT_KNOWN(beat_known, {tvalid_i, !tvalid_i || !$isunknown({tlast_i, tuser_i, tkeep_i})})
  `LUG_ASSERT(keep_contiguous, !tvalid_i || ((33'(tkeep_i) + 1'b1) & 33'(tkeep_i)) == '0)
  `LUG_ASSERT(keep_full_before_last, !tvalid_i || tlast_i || &tkeep_i)
  `LUG_ASSERT(keep_nonzero, !tvalid_i || tkeep_i[0])
  `LUG_ASSERT(tags_never_full, !tag_push || tag_push_ready)
  `LUG_ASSERT(result_has_tag, !crc_done || tag_valid)
  `LUG_ASSERT(one_write, !(line_write && flush_q))
  `LUG_ASSERT(lines_when_allocated, !wr_valid_o || has_lines_q || flush_q)
  `LUG_ASSERT_HANDSHAKE(out_hold, out_valid_o, out_ready_i, out_o)

endmodule
