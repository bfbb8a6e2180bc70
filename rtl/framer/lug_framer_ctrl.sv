`include "lug_assert.svh"

// A control frame is queued on its plane at once, and its ICRC follows
// CtrlCrcLatency cycles later into a second queue of the plane.
module lug_framer_ctrl
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_framer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // control DSCP and hop limit only
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t                    glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input plane_addr_t [NumPlanes-1:0] local_addr_i,

    input logic       req_valid_i,
    // the endpoint kinds go to QP 0x2 and the others to the QP context's
    // dest_qpn, so dst_qpn is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_req_t  req_i,
    input hdr_ctx_t   ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input peer_addr_t peer_i,

    output logic                        frame_valid_o,
    output logic        [PlaneIdxW-1:0] frame_plane_o,
    output ctrl_frame_t                 frame_o,

    output logic                 icrc_valid_o,
    output logic [PlaneIdxW-1:0] icrc_plane_o,
    output logic [         31:0] icrc_o
);

  localparam int unsigned CrcExcessW = $clog2(CtrlFrameBytes);
  localparam int unsigned CtrlCrcLatency = 3 + (CrcExcessW + 1) / 2;
  localparam int unsigned StackBits = CtrlHdrBytes * 8;

  // kind decode
  logic [7:0] opcode;
  logic [CtrlLenW-1:0] ext_len;
  logic endpoint;

  always_comb begin
    endpoint = 1'b0;
    case (req_i.kind)
      CtrlNack: begin
        opcode  = OpNack;
        ext_len = CtrlLenW'(NethBytes);
      end
      CtrlRprobe: begin
        opcode  = OpRprobe;
        ext_len = CtrlLenW'(PethBytes);
      end
      CtrlEpReq: begin
        opcode   = OpEpReq;
        ext_len  = CtrlLenW'(ErthBytes);
        endpoint = 1'b1;
      end
      CtrlEpReply: begin
        opcode   = OpEpReply;
        ext_len  = CtrlLenW'(EethBytes);
        endpoint = 1'b1;
      end
      default: begin
        opcode  = OpSack;
        ext_len = CtrlLenW'(SethBytes + CcStateBytes);
      end
    endcase
  end

  // header stack
  eth_hdr_t eth;
  ipv6_hdr_t ip;
  udp_hdr_t udp;
  bth_t bth;
  plane_addr_t local_addr;
  logic [15:0] ip_payload_len;
  logic [CtrlLenW-1:0] frame_len;
  logic [StackBits-1:0] stack;

  assign local_addr = local_addr_i[req_i.plane[PlaneSelW-1:0]];
  assign ip_payload_len = 16'(UdpBytes + BthBytes + IcrcBytes) + 16'(ext_len);
  assign frame_len = CtrlLenW'(CtrlHdrBytes + IcrcBytes) + ext_len;

  always_comb begin
    eth.dst_mac    = req_i.swap ? req_i.dst_mac : peer_i.mac;
    eth.src_mac    = local_addr.mac;
    eth.ethertype  = EthTypeIpv6;

    ip.version     = 4'd6;
    ip.dscp        = glb_i.dscp_ctrl;
    ip.ecn         = 2'b00;
    ip.flow_label  = {4'b0000, req_i.ev};
    ip.payload_len = ip_payload_len;
    ip.next_hdr    = IpNextUdp;
    ip.hop_limit   = glb_i.hop_limit;
    ip.src_gid     = local_addr.gid;
    ip.dst_gid     = req_i.swap ? req_i.dst_gid : peer_i.gid;

    udp.src_port   = req_i.ev;
    udp.dst_port   = UdpPortRoce;
    udp.length     = ip_payload_len;
    udp.checksum   = '0;

    bth            = '0;
    bth.opcode     = opcode;
    bth.pkey       = DefaultPkey;
    bth.dest_qp    = endpoint ? EndpointQpn : ctx_i.dest_qpn;
    bth.psn        = req_i.psn;
  end

  assign stack = {eth, ip, udp, bth};

  // wire byte i to lane i, extension bytes past the kind's length are zero
  logic [CtrlFrameW-1:0] word;

  always_comb begin
    word = '0;
    for (int unsigned i = 0; i < CtrlHdrBytes; i++) begin
      word[8*i+:8] = stack[StackBits-8*(i+1)+:8];
    end
    for (int unsigned i = 0; i < ExtHdrBytes; i++) begin
      if (CtrlLenW'(i) < ext_len) begin
        word[8*(CtrlHdrBytes+i)+:8] = req_i.ext[ExtHdrW-8*(i+1)+:8];
      end
    end
  end

  assign frame_valid_o = req_valid_i;
  assign frame_plane_o = req_i.plane;
  assign frame_o.data  = word;
  assign frame_o.len   = frame_len;

  // ICRC
  logic crc_done;
  logic [CtrlCrcLatency-1:0] plane_valid_q;
  logic [CtrlCrcLatency-1:0][PlaneIdxW-1:0] plane_q;

  lug_crc32 #(
      .Bytes(CtrlFrameBytes)
  ) u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(req_valid_i),
      .sop_i  (1'b1),
      .eop_i  (1'b1),
      .data_i ((word & IcrcKeep) | IcrcSet),
      .bytes_i(frame_len - CtrlLenW'(IcrcBytes)),
      .done_o (crc_done),
      .crc_o  (icrc_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_valid_q <= '0;
    end else begin
      plane_valid_q <= {plane_valid_q[CtrlCrcLatency-2:0], req_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    plane_q <= {plane_q[CtrlCrcLatency-2:0], req_i.plane};
  end

  assign icrc_valid_o = crc_done;
  assign icrc_plane_o = plane_q[CtrlCrcLatency-1];

  `LUG_ASSERT(crc_in_step, crc_done == plane_valid_q[CtrlCrcLatency-1])
  `LUG_ASSERT(frame_fits, !req_valid_i || 32'(frame_len) <= CtrlFrameBytes)
  `LUG_ASSERT(kind_known, !req_valid_i || 32'(req_i.kind) <= 32'(CtrlEpReply))

endmodule
