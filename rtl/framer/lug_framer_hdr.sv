`include "lug_assert.svh"

module lug_framer_hdr
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_framer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [      TsW-1:0] now_i,
    // DSCP codepoints and hop limit only
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t                    glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input plane_addr_t [NumPlanes-1:0] local_addr_i,

    // only the fields of the read descriptor are read
    input logic    rd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input tx_cmd_t rd_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic       data_valid_i,
    input tx_cmd_t    data_cmd_i,
    // the peer was used for the address lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input hdr_ctx_t   data_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input peer_addr_t data_peer_i,

    output logic     rd_desc_valid_o,
    input  logic     rd_desc_pop_i,
    output rd_desc_t rd_desc_o,

    output logic       beat_desc_valid_o,
    input  logic       beat_desc_pop_i,
    output beat_desc_t beat_desc_o
);

  localparam int unsigned StackBits = HdrMaxBytes * 8;

  // only the fields that reach the wire or the buffer are read
  /* verilator lint_off UNUSEDSIGNAL */
  tx_cmd_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cmd = data_cmd_i;

  // header stack in wire order, ImmDt last
  eth_hdr_t eth;
  ipv6_hdr_t ip;
  udp_hdr_t udp;
  bth_t bth;
  meth_t meth;
  tseth_t tseth;
  reth_t reth;
  logic [HdrLenW-1:0] hdr_len;
  logic [15:0] ip_payload_len;
  plane_addr_t local_addr;
  logic [StackBits-1:0] stack;
  logic [HdrBits-1:0] lanes;

  assign local_addr = local_addr_i[cmd.plane[PlaneSelW-1:0]];
  assign hdr_len = cmd.imm ? HdrLenW'(HdrMaxBytes) : HdrLenW'(DataHdrTsBytes);
  assign ip_payload_len = 16'(hdr_len) - 16'(UdpOffset) + 16'(cmd.len) + 16'(IcrcBytes);

  always_comb begin
    eth.dst_mac    = data_peer_i.mac;
    eth.src_mac    = local_addr.mac;
    eth.ethertype  = EthTypeIpv6;

    ip.version     = 4'd6;
    ip.dscp        = (cmd.kind == CmdRtx) ? glb_i.dscp_rtx : glb_i.dscp_data;
    ip.ecn         = 2'b10;
    ip.flow_label  = {4'b0000, cmd.ev};
    ip.payload_len = ip_payload_len;
    ip.next_hdr    = IpNextUdp;
    ip.hop_limit   = glb_i.hop_limit;
    ip.src_gid     = local_addr.gid;
    ip.dst_gid     = data_peer_i.gid;

    udp.src_port   = cmd.ev;
    udp.dst_port   = UdpPortRoce;
    udp.length     = ip_payload_len;
    udp.checksum   = '0;

    bth            = '0;
    bth.opcode     = cmd.imm ? OpWriteImm : OpWrite;
    bth.pkey       = DefaultPkey;
    bth.dest_qp    = data_ctx_i.dest_qpn;
    bth.ack_req    = cmd.last || data_ctx_i.ack_req_all;
    bth.rtx        = cmd.kind == CmdRtx;
    bth.tsh        = 1'b1;
    bth.psn        = cmd.psn;

    meth           = '0;
    meth.last_psn  = cmd.last_psn;
    meth.attempt   = cmd.attempt;
    meth.first     = cmd.first;
    meth.last      = cmd.last;
    meth.imm_msn   = cmd.imm ? cmd.imm_msn : '0;
    meth.path      = cmd.path;

    tseth          = '0;
    tseth.ts       = now_i;

    reth.va        = cmd.remote_va;
    reth.rkey      = cmd.rkey;
    reth.dma_len   = cmd.msg_len;
  end

  assign stack = {eth, ip, udp, bth, meth, tseth, reth, cmd.imm_data};

  // wire byte i to lane i
  always_comb begin
    for (int unsigned i = 0; i < HdrMaxBytes; i++) begin
      lanes[8*i+:8] = stack[StackBits-8*(i+1)+:8];
    end
  end

  // payload geometry: the first payload byte sits at lane a of buffer line
  // 0 and leaves at frame byte hdr_len, so lines are rotated up by
  // hdr_len - a and meet beat b at line b + lead - 1
  logic [DpByteW-1:0] addr_lane;
  logic [DpByteW+1:0] shift;
  logic [FrameLenW-1:0] data_end;
  logic [FrameLenW-1:0] frame_end;
  logic [FrameLenW-1:0] data_last;
  rd_desc_t rd_desc;
  beat_desc_t beat_desc;

  assign addr_lane = cmd.local_addr[DpByteW-1:0];
  assign shift = (DpByteW + 2)'(hdr_len) - (DpByteW + 2)'(addr_lane) + (DpByteW + 2)'(DpBytes);
  assign data_end = FrameLenW'(hdr_len) + FrameLenW'(cmd.len);
  assign frame_end = data_end + FrameLenW'(IcrcBytes - 1);
  assign data_last = data_end - 1'b1;

  // read descriptor, from the command as the lookup slot takes it
  logic [DpByteW-1:0] rd_rot;

  assign rd_rot = (rd_cmd_i.imm ? DpByteW'(HdrMaxBytes) : DpByteW'(DataHdrTsBytes)) -
      rd_cmd_i.local_addr[DpByteW-1:0];

  always_comb begin
    rd_desc.line             = rd_cmd_i.line;
    rd_desc.lines            = rd_cmd_i.lines;
    rd_desc.resident         = rd_cmd_i.resident;
    rd_desc.no_path          = rd_cmd_i.no_path;
    rd_desc.rot              = rd_rot;
    rd_desc.qp               = rd_cmd_i.qp;
    rd_desc.rtx              = rd_cmd_i.kind == CmdRtx;
    rd_desc.lap              = rd_cmd_i.lap;
    rd_desc.psn              = rd_cmd_i.psn;
    rd_desc.ift              = rd_cmd_i.ift;
    rd_desc.gen              = rd_cmd_i.gen;

    beat_desc.hdr            = lanes;
    beat_desc.hdr_len        = hdr_len;
    beat_desc.rot            = shift[DpByteW-1:0];
    beat_desc.lead           = 2'd2 - shift[DpByteW+1:DpByteW];
    beat_desc.lines          = cmd.lines;
    beat_desc.data_end       = data_end;
    beat_desc.last_beat      = BeatIdxW'(frame_end >> DpByteW);
    beat_desc.crc_last_beat  = BeatIdxW'(data_last >> DpByteW);
    beat_desc.crc_last_bytes = LineBytesW'(data_last[DpByteW-1:0]) + 1'b1;
    beat_desc.last_bytes     = LineBytesW'(frame_end[DpByteW-1:0]) + 1'b1;
    beat_desc.plane          = cmd.plane;
    beat_desc.resident       = cmd.resident;
  end

  // descriptor queues, room reserved by the lookup's credits
  logic rd_push_ready;
  logic beat_push_ready;

  lug_fifo #(
      .Depth(RdDescDepth),
      .Width($bits(rd_desc_t))
  ) u_rd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(rd_valid_i),
      .push_ready_o(rd_push_ready),
      .push_data_i (rd_desc),
      .pop_valid_o (rd_desc_valid_o),
      .pop_ready_i (rd_desc_pop_i),
      .pop_data_o  (rd_desc_o),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lug_fifo #(
      .Depth(BeatDescDepth),
      .Width($bits(beat_desc_t))
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(data_valid_i && !cmd.no_path),
      .push_ready_o(beat_push_ready),
      .push_data_i (beat_desc),
      .pop_valid_o (beat_desc_valid_o),
      .pop_ready_i (beat_desc_pop_i),
      .pop_data_o  (beat_desc_o),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  `LUG_ASSERT(rd_push_room, !rd_valid_i || rd_push_ready)
  `LUG_ASSERT(rd_kind, !rd_valid_i || rd_cmd_i.kind == CmdData || rd_cmd_i.kind == CmdRtx)
  `LUG_ASSERT(beat_push_room, !data_valid_i || cmd.no_path || beat_push_ready)
  `LUG_ASSERT(data_kind, !data_valid_i || cmd.kind == CmdData || cmd.kind == CmdRtx)
  `LUG_ASSERT(payload_fits, !data_valid_i || 32'(cmd.len) <= MaxMtu)
  `LUG_ASSERT(lead_in_range, !data_valid_i || shift[DpByteW+1:DpByteW] != 2'd3)

endmodule
