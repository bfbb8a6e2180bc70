package tb_lug_rxdl_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  typedef byte unsigned bytes_t[$];

  // destinations as the testbench counts them
  localparam int TbDrop = 0;
  localparam int TbDl = 1;
  localparam int TbTrk = 2;
  localparam int TbFb = 3;
  localparam int TbPath = 4;
  localparam int TbDests = 5;

  // rx drop reasons, as rows of the plane statistics
  localparam int CntFrames = 0;
  localparam int CntBytes = 1;
  localparam int CntDispatched = 2;
  localparam int CntTrimmed = 3;
  localparam int CntNoBuf = 4;
  localparam int CntMac = 5;
  localparam int CntForm = 6;
  localparam int CntIcrc = 7;
  localparam int CntOpcode = 8;
  localparam int CntTrimCtrl = 9;
  localparam int CntQp = 10;
  localparam int CntFull = 11;
  localparam int CntQueue = 12;
  localparam int NumCnt = 13;

  function automatic void put(ref bytes_t frame, input bit [127:0] value, input int count);
    for (int i = count - 1; i >= 0; i--) frame.push_back(byte'(value >> (8 * i)));
  endfunction

  // one packet of a Write, as the requester model keeps it
  class tb_pkt;
    int qp;
    bit [PsnW-1:0] psn;
    bit [PsnW-1:0] last_psn;
    bit first;
    bit last;
    bit imm;
    bit [15:0] imm_msn;
    bit [31:0] imm_data;
    bit [31:0] dma_len;
    longint unsigned va;
    bit [31:0] rkey;
    byte unsigned payload[];
    int attempt;
    bit acked;
    int sent;
    bit sent_once;
    longint due;
    bit resend;
  endclass

  // everything a frame needs, before the bytes are laid out
  class tb_frame;
    int plane;
    bit [7:0] opcode;
    bit [QpnW-1:0] dest_qpn;
    bit [PsnW-1:0] psn;
    bit [15:0] ev;
    bit [5:0] dscp;
    bit [1:0] ecn;
    bit ack_req;
    bit rtx;
    bit tsh;
    bit [47:0] src_mac;
    bit [127:0] src_gid;
    bytes_t ext;
    bytes_t payload;
    bit mac_err;
    bit bad_icrc;
    bit trim_len;
    bit bad_ethertype;
    bit bad_port;
    bytes_t bytes;
    tb_pkt pkt;
    longint queued;
    longint first_beat;

    function void build();
      int plen;
      bit [31:0] crc;
      byte unsigned covered[];
      bytes = {};
      plen  = UdpBytes + BthBytes + ext.size() + payload.size() + IcrcBytes;
      put(bytes, 48'h02_00_00_00_00_01, 6);
      put(bytes, src_mac, 6);
      put(bytes, bad_ethertype ? 16'h0800 : 16'h86DD, 2);
      put(bytes, {4'd6, dscp, ecn, 4'd0, ev}, 4);
      put(bytes, plen, 2);
      put(bytes, 17, 1);
      put(bytes, 64, 1);
      put(bytes, src_gid, 16);
      put(bytes, 128'hFE80_0000_0000_0000_0000_0000_0000_0001, 16);
      put(bytes, ev, 2);
      put(bytes, bad_port ? 16'd4792 : 16'd4791, 2);
      put(bytes, plen, 2);
      put(bytes, 0, 2);
      put(bytes, opcode, 1);
      put(bytes, 0, 1);
      put(bytes, 16'hFFFF, 2);
      put(bytes, 0, 1);
      put(bytes, dest_qpn, 3);
      put(bytes, {ack_req, rtx, tsh, 5'd0}, 1);
      put(bytes, psn, 3);
      foreach (ext[i]) bytes.push_back(ext[i]);
      foreach (payload[i]) bytes.push_back(payload[i]);
      covered = bytes;
      crc = lug_tb_frame_pkg::icrc_of(covered, covered.size());
      if (bad_icrc) crc = crc ^ 32'h0000_0100;
      put(bytes, {crc[7:0], crc[15:8], crc[23:16], crc[31:24]}, 4);
    endfunction

    // a switch trims the payload and the ICRC, keeping the payload length field
    function void cut(int keep);
      while (bytes.size() > keep) void'(bytes.pop_back());
    endfunction
  endclass

endpackage
