package lug_tb_frame_pkg;

  import lug_tb_pkg::*;

  // header offsets and sizes in bytes
  localparam int EthLength = 14;
  localparam int Ipv6Length = 40;
  localparam int UdpLength = 8;
  localparam int BthLength = 12;
  localparam int MethLength = 8;
  localparam int TsethLength = 8;
  localparam int RethLength = 16;
  localparam int ImmLength = 4;
  localparam int IcrcLength = 4;
  localparam int Ipv6Offset = EthLength;
  localparam int UdpOffset = Ipv6Offset + Ipv6Length;
  localparam int BthOffset = UdpOffset + UdpLength;
  localparam int RequestOffset = BthOffset + BthLength;
  localparam int BthFlagsOffset = BthOffset + 8;
  localparam int MaxFrameLength = 9216;

  localparam bit [15:0] EtherTypeIpv6 = 16'h86dd;
  localparam bit [15:0] RocePort = 16'd4791;
  localparam bit [7:0] NextHeaderUdp = 8'd17;
  localparam bit [1:0] EcnCe = 2'b11;

  localparam bit [7:0] OpWrite = 8'hc0;
  localparam bit [7:0] OpWriteImm = 8'hc1;
  localparam bit [7:0] OpSack = 8'hc8;
  localparam bit [7:0] OpNack = 8'hc9;
  localparam bit [7:0] OpProbe = 8'hca;
  localparam bit [7:0] OpEndpointRequest = 8'hd0;
  localparam bit [7:0] OpEndpointReply = 8'hd1;

  localparam int TshBit = 5;
  localparam int RtxBit = 6;
  localparam int AckReqBit = 7;

  typedef byte unsigned byte_array_t[];

  // reflected CRC-32 as used by the ICRC
  bit [31:0] crc_table[256];
  bit crc_table_ready = 0;

  function automatic void build_crc_table();
    for (int index = 0; index < 256; index++) begin
      bit [31:0] value = 32'(index);
      for (int bit_index = 0; bit_index < 8; bit_index++)
      value = value[0] ? (value >> 1) ^ 32'hedb8_8320 : value >> 1;
      crc_table[index] = value;
    end
    crc_table_ready = 1;
  endfunction

  function automatic bit [31:0] crc_byte(bit [31:0] crc, byte unsigned value);
    return crc_table[(crc[7:0]^value)] ^ (crc >> 8);
  endfunction

  class lug_tb_frame;
    byte unsigned data[];
    bit bad = 0;
    bit trimmed = 0;
    bit ecn_marked = 0;
    bit corrupted = 0;
    int plane = 0;
    int direction = 0;
    longint serial = 0;
    longint ingress_cycle = 0;
    longint release_cycle = 0;
    int overtaken = 0;

    function new(int length = 0);
      data = new[length];
    endfunction

    function lug_tb_frame copy();
      lug_tb_frame twin = new(0);
      twin.data = data;
      twin.bad = bad;
      twin.trimmed = trimmed;
      twin.ecn_marked = ecn_marked;
      twin.corrupted = corrupted;
      twin.plane = plane;
      twin.direction = direction;
      twin.serial = serial;
      twin.ingress_cycle = ingress_cycle;
      twin.release_cycle = release_cycle;
      twin.overtaken = overtaken;
      return twin;
    endfunction

    function int length();
      return data.size();
    endfunction

    function bit has_bth();
      return data.size() >= RequestOffset;
    endfunction

    function bit [7:0] opcode();
      return has_bth() ? data[BthOffset] : 8'h00;
    endfunction

    function bit is_data();
      return has_bth() && (opcode() == OpWrite || opcode() == OpWriteImm);
    endfunction

    function bit tsh();
      return has_bth() && data[BthFlagsOffset][TshBit];
    endfunction

    function bit rtx();
      return has_bth() && data[BthFlagsOffset][RtxBit];
    endfunction

    function bit [15:0] entropy();
      if (data.size() < UdpOffset + 2) return 16'h0;
      return {data[UdpOffset], data[UdpOffset+1]};
    endfunction

    function bit [23:0] psn();
      if (!has_bth()) return 24'h0;
      return {data[BthOffset+9], data[BthOffset+10], data[BthOffset+11]};
    endfunction

    function bit [23:0] dest_qp();
      if (!has_bth()) return 24'h0;
      return {data[BthOffset+5], data[BthOffset+6], data[BthOffset+7]};
    endfunction

    function bit [15:0] payload_length_field();
      return {data[Ipv6Offset+4], data[Ipv6Offset+5]};
    endfunction

    function bit [7:0] traffic_class();
      return {data[Ipv6Offset][3:0], data[Ipv6Offset+1][7:4]};
    endfunction

    function bit [5:0] dscp();
      return traffic_class() [7:2];
    endfunction

    function bit [1:0] ecn();
      return traffic_class() [1:0];
    endfunction

    function void set_traffic_class(bit [7:0] value);
      data[Ipv6Offset][3:0]   = value[7:4];
      data[Ipv6Offset+1][7:4] = value[3:0];
    endfunction

    function void set_dscp(bit [5:0] value);
      set_traffic_class({value, ecn()});
    endfunction

    function void set_ecn(bit [1:0] value);
      set_traffic_class({dscp(), value});
    endfunction

    // bytes ahead of the payload of a data request, zero for other frames
    function int header_stack_length();
      int length;
      if (!is_data()) return 0;
      length = RequestOffset + MethLength + RethLength;
      if (tsh()) length += TsethLength;
      if (opcode() == OpWriteImm) length += ImmLength;
      return length;
    endfunction

    function bit can_trim();
      return is_data() && data.size() > header_stack_length();
    endfunction

    function void trim(bit [5:0] trimmed_dscp);
      data = new[header_stack_length()] (data);
      set_dscp(trimmed_dscp);
      trimmed = 1;
    endfunction

    function bit [31:0] compute_icrc();
      return icrc_of(data, data.size() - IcrcLength);
    endfunction

    function bit [31:0] carried_icrc();
      int last = data.size() - 1;
      return {data[last], data[last-1], data[last-2], data[last-3]};
    endfunction

    function void seal();
      bit [31:0] crc = compute_icrc();
      int last = data.size() - 1;
      {data[last], data[last-1], data[last-2], data[last-3]} = crc;
    endfunction

    function bit icrc_ok();
      if (data.size() < RequestOffset + IcrcLength) return 0;
      return compute_icrc() == carried_icrc();
    endfunction

    function string flags();
      string text = "";
      if (trimmed) text = {text, "t"};
      if (ecn_marked) text = {text, "e"};
      if (corrupted) text = {text, "c"};
      if (bad) text = {text, "b"};
      return text == "" ? "-" : text;
    endfunction
  endclass

  // masked as RoCEv2 over IPv6: traffic class, flow label, hop limit, UDP
  // checksum and BTH byte 4 read as ones
  function automatic bit [31:0] icrc_of(const ref byte unsigned data[], input int covered);
    bit [31:0] crc = 32'hffff_ffff;
    if (!crc_table_ready) build_crc_table();
    for (int index = 0; index < 8; index++) crc = crc_byte(crc, 8'hff);
    for (int index = Ipv6Offset; index < covered; index++) begin
      byte unsigned value = data[index];
      if (index == Ipv6Offset) value = value | 8'h0f;
      else if (index >= Ipv6Offset + 1 && index <= Ipv6Offset + 3) value = 8'hff;
      else if (index == Ipv6Offset + 7) value = 8'hff;
      else if (index == UdpOffset + 6 || index == UdpOffset + 7) value = 8'hff;
      else if (index == BthOffset + 4) value = 8'hff;
      crc = crc_byte(crc, value);
    end
    return ~crc;
  endfunction

  // settings of a frame built by a testbench
  class lug_tb_frame_spec;
    bit [47:0] dst_mac = 48'h02_00_00_00_00_02;
    bit [47:0] src_mac = 48'h02_00_00_00_00_01;
    bit [127:0] src_ip = 128'hfd00_0000_0000_0000_0000_0000_0000_0001;
    bit [127:0] dst_ip = 128'hfd00_0000_0000_0000_0000_0000_0000_0002;
    bit [5:0] dscp = 6'd26;
    // ECT(0) on data and Not-ECT on control unless set
    int ecn = -1;
    bit [7:0] hop_limit = 8'd64;
    bit [3:0] flow_label_high = 4'h0;
    bit [15:0] entropy = 16'hc000;
    bit [7:0] opcode = OpWrite;
    bit [23:0] dest_qp = 24'h000010;
    bit [23:0] psn = 24'h0;
    bit ack_request = 0;
    bit tsh = 1;
    bit rtx = 0;
    int payload_length = 256;
    int control_length = 32;
    byte unsigned fill_seed = 8'h00;
  endclass

  // headers after BTH and the payload carry a counting pattern
  function automatic lug_tb_frame build_frame(lug_tb_frame_spec spec);
    lug_tb_frame frame;
    int after_bth;
    int length;
    bit [15:0] udp_length;
    bit [1:0] ecn;
    bit is_request = spec.opcode == OpWrite || spec.opcode == OpWriteImm;

    if (is_request) begin
      after_bth = MethLength + RethLength + spec.payload_length;
      if (spec.tsh) after_bth += TsethLength;
      if (spec.opcode == OpWriteImm) after_bth += ImmLength;
    end else begin
      after_bth = spec.control_length;
    end
    length = RequestOffset + after_bth + IcrcLength;
    frame = new(length);
    udp_length = 16'(length - UdpOffset);

    {frame.data[0], frame.data[1], frame.data[2], frame.data[3], frame.data[4], frame.data[5]} =
        spec.dst_mac;
    {frame.data[6], frame.data[7], frame.data[8], frame.data[9], frame.data[10], frame.data[11]} =
        spec.src_mac;
    {frame.data[12], frame.data[13]} = EtherTypeIpv6;

    frame.data[Ipv6Offset] = {4'h6, spec.dscp[5:2]};
    ecn = spec.ecn >= 0 ? 2'(spec.ecn) : (is_request ? 2'b10 : 2'b00);
    frame.data[Ipv6Offset+1] = {spec.dscp[1:0], ecn, spec.flow_label_high};
    {frame.data[Ipv6Offset+2], frame.data[Ipv6Offset+3]} = spec.entropy;
    {frame.data[Ipv6Offset+4], frame.data[Ipv6Offset+5]} = udp_length;
    frame.data[Ipv6Offset+6] = NextHeaderUdp;
    frame.data[Ipv6Offset+7] = spec.hop_limit;
    for (int index = 0; index < 16; index++) begin
      frame.data[Ipv6Offset+8+index]  = spec.src_ip[127-8*index-:8];
      frame.data[Ipv6Offset+24+index] = spec.dst_ip[127-8*index-:8];
    end

    {frame.data[UdpOffset], frame.data[UdpOffset+1]} = spec.entropy;
    {frame.data[UdpOffset+2], frame.data[UdpOffset+3]} = RocePort;
    {frame.data[UdpOffset+4], frame.data[UdpOffset+5]} = udp_length;
    {frame.data[UdpOffset+6], frame.data[UdpOffset+7]} = 16'h0;

    frame.data[BthOffset] = spec.opcode;
    frame.data[BthOffset+1] = 8'h00;
    {frame.data[BthOffset+2], frame.data[BthOffset+3]} = 16'hffff;
    frame.data[BthOffset+4] = 8'h00;
    {frame.data[BthOffset+5], frame.data[BthOffset+6], frame.data[BthOffset+7]} = spec.dest_qp;
    frame.data[BthFlagsOffset] = {
      spec.ack_request, spec.rtx && is_request, spec.tsh && is_request, 5'b0
    };
    {frame.data[BthOffset+9], frame.data[BthOffset+10], frame.data[BthOffset+11]} = spec.psn;

    for (int index = RequestOffset; index < length - IcrcLength; index++)
    frame.data[index] = 8'(spec.fill_seed + index);
    frame.seal();
    return frame;
  endfunction

  // one line per frame: cycle, instance, direction, plane, flags, bytes in hex
  class lug_tb_frame_dump;
    string path;
    int file = 0;
    longint unsigned lines = 0;

    function new(string path);
      this.path = path;
      file = $fopen(path, "w");
      if (file == 0) fail($sformatf("cannot open frame dump %s", path));
      else $fdisplay(file, "# cycle instance direction plane flags frame");
    endfunction

    function void record(longint cycle, string instance_name, string direction, int plane,
                         lug_tb_frame frame);
      if (file == 0) return;
      $fwrite(file, "%0d %s %s %0d %s ", cycle, instance_name, direction, plane, frame.flags());
      foreach (frame.data[index]) $fwrite(file, "%02x", frame.data[index]);
      $fwrite(file, "\n");
      lines++;
    endfunction

    function void close();
      if (file != 0) $fclose(file);
      file = 0;
    endfunction
  endclass

endpackage
