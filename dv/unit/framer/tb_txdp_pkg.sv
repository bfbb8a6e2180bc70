package tb_txdp_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  typedef byte unsigned bytes_t[$];

  localparam int WireIpv6 = 14;
  localparam int WireUdp = 54;
  localparam int WireBth = 62;
  localparam int WireMeth = 74;
  localparam int WireTseth = 82;
  localparam int WireReth = 90;
  localparam int WireImm = 106;

  // wire settings the model needs besides the command
  typedef struct {
    bit [47:0]  local_mac;
    bit [127:0] local_gid;
    bit [47:0]  peer_mac;
    bit [127:0] peer_gid;
    bit [23:0]  dest_qpn;
    bit         ack_req_all;
    bit [5:0]   dscp;
    bit [7:0]   hop_limit;
  } wire_ctx_t;

  // RoCEv2 ICRC, one bit at a time, reflected polynomial
  function automatic bit [31:0] crc_bits(bit [31:0] crc, byte unsigned value);
    for (int k = 0; k < 8; k++) begin
      bit feedback = crc[0] ^ value[k];
      crc = crc >> 1;
      if (feedback) crc = crc ^ 32'hEDB8_8320;
    end
    return crc;
  endfunction

  // covers 8 bytes of ones, then everything from the IPv6 header up to the
  // ICRC with the variant fields read as ones
  function automatic bit [31:0] icrc_serial(const ref bytes_t frame, input int covered);
    bit [31:0] crc = '1;
    for (int i = 0; i < 8; i++) crc = crc_bits(crc, 8'hFF);
    for (int i = WireIpv6; i < covered; i++) begin
      byte unsigned value = frame[i];
      if (i == WireIpv6) value = value | 8'h0F;
      else if (i == WireIpv6 + 1 || i == WireIpv6 + 2 || i == WireIpv6 + 3) value = 8'hFF;
      else if (i == WireIpv6 + 7) value = 8'hFF;
      else if (i == WireUdp + 6 || i == WireUdp + 7) value = 8'hFF;
      else if (i == WireBth + 4) value = 8'hFF;
      crc = crc_bits(crc, value);
    end
    return ~crc;
  endfunction

  function automatic void put(ref bytes_t frame, input int offset, input bit [127:0] value,
                              input int count);
    for (int i = 0; i < count; i++) frame[offset+i] = value[8*(count-1-i)+:8];
  endfunction

  function automatic bit [31:0] get(const ref bytes_t frame, input int offset, input int count);
    bit [31:0] value = '0;
    for (int i = 0; i < count; i++) value = {value[23:0], frame[offset+i]};
    return value;
  endfunction

  function automatic void seal(ref bytes_t frame);
    bit [31:0] crc;
    int covered = frame.size() - 4;
    crc = icrc_serial(frame, covered);
    for (int i = 0; i < 4; i++) frame[covered+i] = crc[8*i+:8];
  endfunction

  // Ethernet, IPv6 and UDP of every frame
  function automatic void put_lower(ref bytes_t frame, input wire_ctx_t ctx, input bit [1:0] ecn,
                                    input bit [15:0] ev, input int udp_bytes);
    put(frame, 0, ctx.peer_mac, 6);
    put(frame, 6, ctx.local_mac, 6);
    put(frame, 12, 16'h86DD, 2);
    frame[WireIpv6]   = {4'h6, ctx.dscp[5:2]};
    frame[WireIpv6+1] = {ctx.dscp[1:0], ecn, 4'h0};
    put(frame, WireIpv6 + 2, ev, 2);
    put(frame, WireIpv6 + 4, 16'(udp_bytes), 2);
    frame[WireIpv6+6] = 8'd17;
    frame[WireIpv6+7] = ctx.hop_limit;
    put(frame, WireIpv6 + 8, ctx.local_gid, 16);
    put(frame, WireIpv6 + 24, ctx.peer_gid, 16);
    put(frame, WireUdp, ev, 2);
    put(frame, WireUdp + 2, 16'd4791, 2);
    put(frame, WireUdp + 4, 16'(udp_bytes), 2);
    put(frame, WireUdp + 6, 16'h0000, 2);
  endfunction

  function automatic void put_bth(ref bytes_t frame, input bit [7:0] opcode,
                                  input bit [23:0] dest_qp, input bit [2:0] flags,
                                  input bit [23:0] psn);
    frame[WireBth]   = opcode;
    frame[WireBth+1] = 8'h00;
    put(frame, WireBth + 2, 16'hFFFF, 2);
    frame[WireBth+4] = 8'h00;
    put(frame, WireBth + 5, dest_qp, 3);
    frame[WireBth+8] = {flags, 5'b00000};
    put(frame, WireBth + 9, psn, 3);
  endfunction

  // a data frame with its timestamp left zero and no ICRC yet
  function automatic bytes_t data_frame(tx_cmd_t cmd, wire_ctx_t ctx, const ref bytes_t payload);
    bytes_t frame;
    int hdr = cmd.imm ? 110 : 106;
    int total = hdr + int'(cmd.len) + 4;
    for (int i = 0; i < total; i++) frame.push_back(8'h00);
    put_lower(frame, ctx, 2'b10, cmd.ev, total - WireUdp);
    put_bth(frame, cmd.imm ? 8'hC1 : 8'hC0, ctx.dest_qpn, {
            cmd.last || ctx.ack_req_all, cmd.kind == CmdRtx, 1'b1}, cmd.psn);
    put(frame, WireMeth, cmd.last_psn, 3);
    frame[WireMeth+3] = {cmd.attempt, cmd.first, cmd.last, 2'b00};
    // the WriteIMM message number is 0 in a plain Write
    put(frame, WireMeth + 4, cmd.imm ? cmd.imm_msn : 16'(0), 2);
    frame[WireMeth+6] = 8'(cmd.path);
    put(frame, WireReth, cmd.remote_va, 8);
    put(frame, WireReth + 8, cmd.rkey, 4);
    put(frame, WireReth + 12, cmd.msg_len, 4);
    if (cmd.imm) put(frame, WireImm, cmd.imm_data, 4);
    for (int i = 0; i < int'(cmd.len); i++) frame[hdr+i] = payload[i];
    return frame;
  endfunction

  function automatic int ext_bytes(ctrl_kind_e kind);
    case (kind)
      CtrlNack, CtrlRprobe: return 8;
      CtrlEpReq, CtrlEpReply: return 16;
      default: return 44;
    endcase
  endfunction

  function automatic bit [7:0] ctrl_opcode(ctrl_kind_e kind);
    case (kind)
      CtrlNack: return 8'hC9;
      CtrlRprobe: return 8'hCA;
      CtrlEpReq: return 8'hD0;
      CtrlEpReply: return 8'hD1;
      default: return 8'hC8;
    endcase
  endfunction

  // a control frame, sealed
  function automatic bytes_t ctrl_frame(ctrl_req_t req, wire_ctx_t ctx);
    bytes_t frame;
    int ext = ext_bytes(req.kind);
    int total = 74 + ext + 4;
    bit endpoint = req.kind == CtrlEpReq || req.kind == CtrlEpReply;
    for (int i = 0; i < total; i++) frame.push_back(8'h00);
    put_lower(frame, ctx, 2'b00, req.ev, total - WireUdp);
    put_bth(frame, ctrl_opcode(req.kind), endpoint ? 24'h000002 : ctx.dest_qpn, 3'b000, req.psn);
    for (int i = 0; i < ext; i++) frame[74+i] = req.ext[ExtHdrW-8*(i+1)+:8];
    seal(frame);
    return frame;
  endfunction

  class txdp_expect;
    bytes_t bytes;
    bit is_data;
    bit check_payload = 1;
    int plane;
    bit [23:0] psn;
    longint made;
    longint accepted = -1;
    int payload_from;
    int payload_to;
  endclass

endpackage
