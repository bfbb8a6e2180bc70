package lug_ref_pkg;

  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;

  typedef bit [23:0] psn_t;
  typedef byte unsigned bytes_t[];

  // opcodes and codes on the wire
  localparam bit [7:0] WireWrite = 8'hc0;
  localparam bit [7:0] WireWriteImm = 8'hc1;
  localparam bit [7:0] WireSack = 8'hc8;
  localparam bit [7:0] WireNack = 8'hc9;
  localparam bit [7:0] WireProbe = 8'hca;
  localparam bit [7:0] WireEndpointRequest = 8'hd0;
  localparam bit [7:0] WireEndpointReply = 8'hd1;

  localparam bit [3:0] ReasonTrimmed = 4'd1;
  localparam bit [3:0] ReasonResource = 4'd2;
  localparam bit [3:0] ReasonAccess = 4'd3;
  localparam bit [3:0] ReasonRemote = 4'd4;

  localparam bit [7:0] WqeOpWrite = 8'h01;
  localparam bit [7:0] WqeOpWriteImm = 8'h02;

  localparam bit [7:0] CqeKindWrite = 8'h01;
  localparam bit [7:0] CqeKindWriteImm = 8'h02;
  localparam bit [7:0] CqeKindResponder = 8'h81;

  localparam bit [7:0] StatusSuccess = 8'h00;
  localparam bit [7:0] StatusRetry = 8'h01;
  localparam bit [7:0] StatusResourceRetry = 8'h02;
  localparam bit [7:0] StatusRemoteAccess = 8'h03;
  localparam bit [7:0] StatusRemoteOp = 8'h04;
  localparam bit [7:0] StatusMalformed = 8'h05;
  localparam bit [7:0] StatusLocalRead = 8'h06;
  localparam bit [7:0] StatusLocalWrite = 8'h07;
  localparam bit [7:0] StatusFlushed = 8'h08;
  localparam bit [7:0] StatusCqOverflow = 8'h09;

  localparam int BlockSize = 64;
  localparam int MaxMprBlocks = 16;
  localparam bit [23:0] EndpointQpn = 24'h000002;

  // header lengths after BTH
  localparam int SethLength = 24;
  localparam int CcStateLength = 20;
  localparam int NethLength = 8;
  localparam int PethLength = 8;
  localparam int ErthLength = 16;

  // serial PSN arithmetic
  function automatic bit psn_below(psn_t a, psn_t b);
    psn_t difference = a - b;
    return difference[23];
  endfunction

  function automatic psn_t psn_later(psn_t a, psn_t b);
    return psn_below(a, b) ? b : a;
  endfunction

  // signed distance from reference to psn, for windows far below 2^23
  function automatic int psn_distance(psn_t psn, psn_t reference);
    psn_t difference = psn - reference;
    return difference[23] ? int'(difference) - (1 << 24) : int'(difference);
  endfunction

  function automatic bit seq_newer(bit [15:0] a, bit [15:0] b);
    bit [15:0] difference = a - b;
    return difference != 0 && !difference[15];
  endfunction

  function automatic bytes_t le_bytes(bit [63:0] value, int count);
    bytes_t result = new[count];
    foreach (result[index]) result[index] = value[8*index+:8];
    return result;
  endfunction

  function automatic bit [63:0] le_value(const ref bytes_t data, input int offset, input int count);
    bit [63:0] value = '0;
    for (int index = 0; index < count; index++) value[8*index+:8] = data[offset+index];
    return value;
  endfunction

  function automatic bit [63:0] be_value(const ref byte unsigned data[], input int offset,
                                         input int count);
    bit [63:0] value = '0;
    for (int index = 0; index < count; index++) value = {value[55:0], data[offset+index]};
    return value;
  endfunction

  function automatic void be_put(ref byte unsigned data[], input int offset, input int count,
                                 input bit [127:0] value);
    for (int index = 0; index < count; index++) data[offset+index] = value[8*(count-1-index)+:8];
  endfunction

  // one send queue entry
  class lug_ref_wqe;
    bit [7:0] opcode = WqeOpWrite;
    bit [63:0] wr_id;
    bit [63:0] local_addr;
    bit [31:0] length;
    bit [63:0] remote_va;
    bit [31:0] rkey;
    bit [31:0] imm;

    function bit is_imm();
      return opcode == WqeOpWriteImm;
    endfunction

    function bytes_t encode();
      bytes_t data = new[64];
      foreach (data[index]) data[index] = 8'h00;
      data[0] = opcode;
      for (int index = 0; index < 8; index++) begin
        data[4+index]  = wr_id[8*index+:8];
        data[12+index] = local_addr[8*index+:8];
        data[28+index] = remote_va[8*index+:8];
      end
      for (int index = 0; index < 4; index++) begin
        data[24+index] = length[8*index+:8];
        data[36+index] = rkey[8*index+:8];
        data[40+index] = imm[8*index+:8];
      end
      return data;
    endfunction

    function string text();
      return $sformatf(
          "op %0h wr_id %h local %h len %0d remote %h rkey %h imm %h",
          opcode,
          wr_id,
          local_addr,
          length,
          remote_va,
          rkey,
          imm
      );
    endfunction
  endclass

  // one completion entry; the expected form may leave the status open
  class lug_ref_cqe;
    bit phase;
    bit [7:0] kind;
    bit [7:0] status;
    bit [23:0] qpn;
    bit [15:0] sq_index;
    bit [63:0] wr_id;
    bit [31:0] byte_len;
    bit [31:0] imm;
    bit [7:0] reserved_low;
    bit reserved_set;
    bit any_error_status = 0;

    function void decode(const ref bytes_t data);
      phase = data[0][0];
      reserved_low = {1'b0, data[0][7:1]};
      kind = data[1];
      status = data[2];
      qpn = 24'(le_value(data, 3, 3));
      sq_index = 16'(le_value(data, 6, 2));
      wr_id = le_value(data, 8, 8);
      byte_len = 32'(le_value(data, 16, 4));
      imm = 32'(le_value(data, 20, 4));
      reserved_set = reserved_low != 0 || le_value(data, 24, 8) != 0;
    endfunction

    function string text();
      return $sformatf(
          "kind %02h status %02h qpn %06h sq %0d wr_id %h len %0d imm %h",
          kind,
          status,
          qpn,
          sq_index,
          wr_id,
          byte_len,
          imm
      );
    endfunction

    // an empty string when seen matches this expectation
    function string differences(lug_ref_cqe seen);
      string text = "";
      if (seen.kind != kind) text = {text, " kind"};
      if (any_error_status) begin
        if (seen.status == StatusSuccess) text = {text, " status"};
      end else if (seen.status != status) text = {text, " status"};
      if (seen.qpn != qpn) text = {text, " qpn"};
      if (seen.sq_index != sq_index) text = {text, " sq_index"};
      if (seen.wr_id != wr_id) text = {text, " wr_id"};
      if (seen.byte_len != byte_len) text = {text, " byte_len"};
      if (seen.imm != imm) text = {text, " imm"};
      if (seen.reserved_set) text = {text, " reserved"};
      return text;
    endfunction
  endclass

  // addressing of one side of a flow on the fabric
  class lug_ref_endpoint;
    bit [ 47:0] mac[];
    bit [127:0] gid[];

    function new(int planes);
      mac = new[planes];
      gid = new[planes];
    endfunction
  endclass

  // one data packet; trimmed packets keep their header fields only
  class lug_ref_packet;
    bit imm_op;
    bit [23:0] dest_qpn;
    psn_t psn;
    psn_t last_psn;
    bit ack_req;
    bit rtx;
    bit tsh = 1;
    bit [3:0] attempt;
    bit first;
    bit last;
    bit [15:0] imm_msn;
    bit [31:0] ts;
    bit [63:0] va;
    bit [31:0] rkey;
    bit [31:0] dma_len;
    bit [31:0] imm;
    bytes_t payload;
    bit trimmed;
    int plane;
    bit [15:0] ev;
    bit [5:0] dscp;
    bit [1:0] ecn;

    function string text();
      return $sformatf(
          "%s qpn %06h psn %06h last %06h attempt %0d%s%s%s va %h len %0d of %0d",
          imm_op ? "WriteImm" : "Write",
          dest_qpn,
          psn,
          last_psn,
          attempt,
          first ? " first" : "",
          last ? " last" : "",
          rtx ? " rtx" : "",
          va,
          payload.size(),
          dma_len
      );
    endfunction
  endclass

  class lug_ref_sack;
    bit [23:0] dest_qpn;
    psn_t cum_ack;
    bit [7:0] mpr;
    psn_t placed;
    psn_t base;
    bit [63:0] bitmap;
    bit [15:0] imm_limit;
    bit [15:0] seq;
    bit [15:0] ecn_count;
    bit [15:0] pkt_count;
    bit [31:0] rx_bytes;
    bit [15:0] reflected_ev;
    bit [7:0] bp_level;
    bit [31:0] ts;
    bit [31:0] service_time;
    int plane;
    bit [15:0] ev;

    function string text();
      return $sformatf(
          "SACK qpn %06h seq %0d cum %06h placed %06h mpr %0d base %06h map %h",
          dest_qpn,
          seq,
          cum_ack,
          placed,
          mpr,
          base,
          bitmap
      );
    endfunction
  endclass

  class lug_ref_nack;
    bit [23:0] dest_qpn;
    psn_t psn;
    bit [3:0] reason;
    bit [3:0] attempt;
    bit [15:0] reflected_ev;
    int plane;
    bit [15:0] ev;

    function string text();
      return $sformatf("NACK qpn %06h psn %06h reason %0d attempt %0d", dest_qpn, psn, reason,
                       attempt);
    endfunction
  endclass

  // what a frame turned out to be
  typedef enum int {
    FrameData,
    FrameSack,
    FrameNack,
    FrameProbe,
    FrameEndpointRequest,
    FrameEndpointReply,
    FrameBad,
    FrameOther
  } frame_kind_e;

  // header fields shared by all frame kinds
  class lug_ref_header;
    bit [47:0] dst_mac;
    bit [47:0] src_mac;
    bit [5:0] dscp;
    bit [1:0] ecn;
    bit [15:0] ev;
    bit [127:0] src_gid;
    bit [127:0] dst_gid;
    bit [7:0] hop_limit;
    bit [7:0] opcode;
    bit [23:0] dest_qpn;
    bit ack_req;
    bit rtx;
    bit tsh;
    psn_t psn;
    int payload_length;
    bit trimmed;
    bit icrc_ok;
  endclass

  // decoding of frames; a short or foreign frame gives FrameBad or FrameOther
  class lug_ref_codec;
    bit [5:0] trimmed_dscp = 6'd8;

    function frame_kind_e decode_header(lug_tb_frame frame, lug_ref_header header);
      int length = frame.length();
      if (length < RequestOffset) return FrameBad;
      header.dst_mac = 48'(be_value(frame.data, 0, 6));
      header.src_mac = 48'(be_value(frame.data, 6, 6));
      if (be_value(frame.data, 12, 2) != 64'h86dd) return FrameOther;
      header.dscp = frame.dscp();
      header.ecn = frame.ecn();
      header.ev = frame.entropy();
      header.payload_length = int'(frame.payload_length_field());
      header.hop_limit = frame.data[Ipv6Offset+7];
      header.src_gid = {
        be_value(frame.data, Ipv6Offset + 8, 8), be_value(frame.data, Ipv6Offset + 16, 8)
      };
      header.dst_gid = {
        be_value(frame.data, Ipv6Offset + 24, 8), be_value(frame.data, Ipv6Offset + 32, 8)
      };
      header.opcode = frame.opcode();
      header.dest_qpn = frame.dest_qp();
      header.ack_req = frame.data[BthFlagsOffset][AckReqBit];
      header.rtx = frame.rtx();
      header.tsh = frame.tsh();
      header.psn = frame.psn();
      header.trimmed = header.dscp == trimmed_dscp || length < EthLength + Ipv6Length + header.payload_length;
      header.icrc_ok = !header.trimmed && frame.icrc_ok();
      if (frame.bad) return FrameBad;
      case (header.opcode)
        WireWrite, WireWriteImm: return FrameData;
        WireSack:
        return length >= RequestOffset + SethLength + CcStateLength + IcrcLength ? FrameSack : FrameBad;
        WireNack: return length >= RequestOffset + NethLength + IcrcLength ? FrameNack : FrameBad;
        WireProbe: return FrameProbe;
        WireEndpointRequest: return FrameEndpointRequest;
        WireEndpointReply: return FrameEndpointReply;
        default: return FrameOther;
      endcase
    endfunction

    function lug_ref_packet decode_data(lug_tb_frame frame, lug_ref_header header);
      lug_ref_packet packet = new();
      int offset = RequestOffset;
      int stack;
      packet.imm_op = header.opcode == WireWriteImm;
      packet.dest_qpn = header.dest_qpn;
      packet.psn = header.psn;
      packet.ack_req = header.ack_req;
      packet.rtx = header.rtx;
      packet.tsh = header.tsh;
      packet.ev = header.ev;
      packet.dscp = header.dscp;
      packet.ecn = header.ecn;
      packet.trimmed = header.trimmed;
      stack = RequestOffset + MethLength + RethLength + (header.tsh ? TsethLength : 0) +
          (packet.imm_op ? ImmLength : 0);
      if (frame.length() < stack) return null;
      packet.last_psn = 24'(be_value(frame.data, offset, 3));
      packet.attempt = frame.data[offset+3][7:4];
      packet.first = frame.data[offset+3][3];
      packet.last = frame.data[offset+3][2];
      packet.imm_msn = 16'(be_value(frame.data, offset + 4, 2));
      offset += MethLength;
      if (header.tsh) begin
        packet.ts = 32'(be_value(frame.data, offset, 4));
        offset += TsethLength;
      end
      packet.va = be_value(frame.data, offset, 8);
      packet.rkey = 32'(be_value(frame.data, offset + 8, 4));
      packet.dma_len = 32'(be_value(frame.data, offset + 12, 4));
      offset += RethLength;
      if (packet.imm_op) begin
        packet.imm = 32'(be_value(frame.data, offset, 4));
        offset += ImmLength;
      end
      if (header.trimmed) begin
        packet.payload = new[0];
      end else begin
        int length = frame.length() - IcrcLength - offset;
        packet.payload = new[length < 0 ? 0 : length];
        foreach (packet.payload[index]) packet.payload[index] = frame.data[offset+index];
      end
      return packet;
    endfunction

    function lug_ref_sack decode_sack(lug_tb_frame frame, lug_ref_header header);
      lug_ref_sack sack = new();
      int seth = RequestOffset;
      int cc = RequestOffset + SethLength;
      sack.dest_qpn = header.dest_qpn;
      sack.ev = header.ev;
      sack.cum_ack = 24'(be_value(frame.data, seth, 3));
      sack.mpr = frame.data[seth+3];
      sack.placed = 24'(be_value(frame.data, seth + 4, 3));
      sack.base = 24'(be_value(frame.data, seth + 8, 3));
      sack.bitmap = be_value(frame.data, seth + 12, 8);
      sack.imm_limit = 16'(be_value(frame.data, seth + 20, 2));
      sack.seq = 16'(be_value(frame.data, seth + 22, 2));
      sack.ecn_count = 16'(be_value(frame.data, cc, 2));
      sack.pkt_count = 16'(be_value(frame.data, cc + 2, 2));
      sack.rx_bytes = 32'(be_value(frame.data, cc + 4, 4));
      sack.reflected_ev = 16'(be_value(frame.data, cc + 8, 2));
      sack.bp_level = frame.data[cc+10];
      sack.ts = 32'(be_value(frame.data, cc + 12, 4));
      sack.service_time = 32'(be_value(frame.data, cc + 16, 4));
      return sack;
    endfunction

    function lug_ref_nack decode_nack(lug_tb_frame frame, lug_ref_header header);
      lug_ref_nack nack = new();
      int neth = RequestOffset;
      nack.dest_qpn = header.dest_qpn;
      nack.ev = header.ev;
      nack.psn = 24'(be_value(frame.data, neth, 3));
      nack.reason = frame.data[neth+4][7:4];
      nack.attempt = frame.data[neth+4][3:0];
      nack.reflected_ev = 16'(be_value(frame.data, neth + 5, 2));
      return nack;
    endfunction

    // frames the model itself sends, in the self-test
    local function lug_tb_frame frame_shell(int after_bth, bit [7:0] opcode, bit [23:0] dest_qpn,
                                            psn_t psn, bit [15:0] ev, bit [5:0] dscp, bit [1:0] ecn,
                                            lug_ref_endpoint source, lug_ref_endpoint destination,
                                            int plane);
      int length = RequestOffset + after_bth + IcrcLength;
      lug_tb_frame frame = new(length);
      foreach (frame.data[index]) frame.data[index] = 8'h00;
      be_put(frame.data, 0, 6, 128'(destination.mac[plane]));
      be_put(frame.data, 6, 6, 128'(source.mac[plane]));
      be_put(frame.data, 12, 2, 128'(16'h86dd));
      frame.data[Ipv6Offset]   = {4'h6, dscp[5:2]};
      frame.data[Ipv6Offset+1] = {dscp[1:0], ecn, 4'h0};
      be_put(frame.data, Ipv6Offset + 2, 2, 128'(ev));
      be_put(frame.data, Ipv6Offset + 4, 2, 128'(length - UdpOffset));
      frame.data[Ipv6Offset+6] = 8'd17;
      frame.data[Ipv6Offset+7] = 8'd64;
      be_put(frame.data, Ipv6Offset + 8, 16, source.gid[plane]);
      be_put(frame.data, Ipv6Offset + 24, 16, destination.gid[plane]);
      be_put(frame.data, UdpOffset, 2, 128'(ev));
      be_put(frame.data, UdpOffset + 2, 2, 128'(16'd4791));
      be_put(frame.data, UdpOffset + 4, 2, 128'(length - UdpOffset));
      frame.data[BthOffset] = opcode;
      be_put(frame.data, BthOffset + 2, 2, 128'(16'hffff));
      be_put(frame.data, BthOffset + 5, 3, 128'(dest_qpn));
      be_put(frame.data, BthOffset + 9, 3, 128'(psn));
      return frame;
    endfunction

    function lug_tb_frame encode_data(lug_ref_packet packet, bit [5:0] dscp,
                                      lug_ref_endpoint source, lug_ref_endpoint destination);
      int offset = RequestOffset;
      int after_bth = MethLength + TsethLength + RethLength + (packet.imm_op ? ImmLength : 0) +
          packet.payload.size();
      lug_tb_frame frame = frame_shell(
          after_bth,
          packet.imm_op ? WireWriteImm : WireWrite,
          packet.dest_qpn,
          packet.psn,
          packet.ev,
          dscp,
          2'b10,
          source,
          destination,
          packet.plane
      );
      frame.data[BthFlagsOffset] = {packet.ack_req, packet.rtx, 1'b1, 5'b0};
      be_put(frame.data, offset, 3, 128'(packet.last_psn));
      frame.data[offset+3] = {packet.attempt, packet.first, packet.last, 2'b00};
      be_put(frame.data, offset + 4, 2, 128'(packet.imm_msn));
      offset += MethLength;
      be_put(frame.data, offset, 4, 128'(packet.ts));
      offset += TsethLength;
      be_put(frame.data, offset, 8, 128'(packet.va));
      be_put(frame.data, offset + 8, 4, 128'(packet.rkey));
      be_put(frame.data, offset + 12, 4, 128'(packet.dma_len));
      offset += RethLength;
      if (packet.imm_op) begin
        be_put(frame.data, offset, 4, 128'(packet.imm));
        offset += ImmLength;
      end
      foreach (packet.payload[index]) frame.data[offset+index] = packet.payload[index];
      frame.plane = packet.plane;
      frame.seal();
      return frame;
    endfunction

    function lug_tb_frame encode_sack(lug_ref_sack sack, bit [5:0] dscp, lug_ref_endpoint source,
                                      lug_ref_endpoint destination);
      int seth = RequestOffset;
      int cc = RequestOffset + SethLength;
      lug_tb_frame frame = frame_shell(
          SethLength + CcStateLength,
          WireSack,
          sack.dest_qpn,
          sack.cum_ack,
          sack.ev,
          dscp,
          2'b00,
          source,
          destination,
          sack.plane
      );
      be_put(frame.data, seth, 3, 128'(sack.cum_ack));
      frame.data[seth+3] = sack.mpr;
      be_put(frame.data, seth + 4, 3, 128'(sack.placed));
      be_put(frame.data, seth + 8, 3, 128'(sack.base));
      be_put(frame.data, seth + 12, 8, 128'(sack.bitmap));
      be_put(frame.data, seth + 20, 2, 128'(sack.imm_limit));
      be_put(frame.data, seth + 22, 2, 128'(sack.seq));
      be_put(frame.data, cc, 2, 128'(sack.ecn_count));
      be_put(frame.data, cc + 2, 2, 128'(sack.pkt_count));
      be_put(frame.data, cc + 4, 4, 128'(sack.rx_bytes));
      be_put(frame.data, cc + 8, 2, 128'(sack.reflected_ev));
      frame.data[cc+10] = sack.bp_level;
      be_put(frame.data, cc + 12, 4, 128'(sack.ts));
      be_put(frame.data, cc + 16, 4, 128'(sack.service_time));
      frame.plane = sack.plane;
      frame.seal();
      return frame;
    endfunction

    function lug_tb_frame encode_nack(lug_ref_nack nack, bit [5:0] dscp, lug_ref_endpoint source,
                                      lug_ref_endpoint destination);
      int neth = RequestOffset;
      lug_tb_frame frame = frame_shell(
          NethLength,
          WireNack,
          nack.dest_qpn,
          nack.psn,
          nack.ev,
          dscp,
          2'b00,
          source,
          destination,
          nack.plane
      );
      be_put(frame.data, neth, 3, 128'(nack.psn));
      frame.data[neth+4] = {nack.reason, nack.attempt};
      be_put(frame.data, neth + 5, 2, 128'(nack.reflected_ev));
      frame.plane = nack.plane;
      frame.seal();
      return frame;
    endfunction
  endclass

endpackage
