`include "lug_assert.svh"

module lug_tracker
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
#(
    parameter bit RtxHold = 1'b0
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic     [TsW-1:0] now_i,
    input glb_cfg_t           glb_i,

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  tx_cmd_t cmd_i,

    input  logic    hdr_valid_i,
    output logic    hdr_ready_o,
    input  rx_hdr_t hdr_i,

    output logic  retx_valid_o,
    input  logic  retx_ready_i,
    input  logic  retx_decline_i = 1'b0,
    output retx_t retx_o,

    input  logic      path_gate_valid_i = 1'b0,
    output logic      path_gate_ready_o,
    input  gate_evt_t path_gate_i = '0,

    // left open, the read port is idle and no packet-done event arrives
    input  logic                  ift_rd_en_i = 1'b0,
    input  logic       [IftW-1:0] ift_rd_idx_i = '0,
    output ift_state_t            ift_rd_o,

    // only the QP and the retransmit flag of a finished packet are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      tag_valid_i = 1'b0,
    input line_tag_t tag_i = '0,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      edge_evt_valid_o,
    input  logic      edge_evt_ready_i,
    output edge_evt_t edge_evt_o,

    output logic         release_valid_o,
    input  logic         release_ready_i,
    output release_req_t release_o,

    output logic [1:0] ift_ret_o,
    output logic [1:0] blk_ret_o,

    output logic      ctrl_valid_o,
    input  logic      ctrl_ready_i,
    output ctrl_req_t ctrl_o,

    output logic        placed_evt_valid_o,
    input  logic        placed_evt_ready_i,
    output placed_evt_t placed_evt_o,

    output logic     ack_evt_valid_o,
    input  logic     ack_evt_ready_i,
    output ack_evt_t ack_evt_o,

    output logic      path_evt_valid_o,
    input  logic      path_evt_ready_i,
    output path_evt_t path_evt_o,

    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_req_t err_o
);

  // input registers
  logic cmd_valid;
  logic cmd_take;
  tx_cmd_t cmd;
  logic hdr_valid;
  logic hdr_take;
  rx_hdr_t hdr;
  logic qp_evt_valid;
  logic qp_evt_take;
  qp_state_evt_t qp_evt;
  logic cfg_valid;
  logic cfg_take;
  cfg_req_t cfg;

  // Packet-done credit. A retransmit copy that will bring a packet-done event
  // is counted when the port takes it and released when the engine takes the
  // event. The path manager offers the next command only after every consumer
  // took the last one, so the framer can finish at most one counted retransmit
  // ahead of the port, and the queue never holds more than the count plus one.
  localparam int unsigned TagDepth = 16;
  localparam int unsigned TagCountW = $clog2(TagDepth) + 2;

  localparam logic signed [TagCountW-1:0] TagCreditMax = TagCountW'(TagDepth - 2);
  localparam logic signed [TagCountW-1:0] TagCreditLow = -TagCountW'(1);
  localparam logic signed [TagCountW-1:0] TagCreditHigh = TagCountW'(TagDepth - 1);

  logic signed [TagCountW-1:0] tag_credit_q;
  logic cmd_room;
  logic cmd_skid_ready;
  logic cmd_counted;
  logic tag_done;

  assign cmd_room = !RtxHold || tag_credit_q <= TagCreditMax;
  assign cmd_ready_o = cmd_skid_ready && cmd_room;
  assign cmd_counted = RtxHold && cmd_valid_i && cmd_ready_o && cmd_i.kind == CmdRtx &&
      !cmd_i.no_path && cmd_i.len != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_credit_q <= '0;
    end else begin
      tag_credit_q <= tag_credit_q + $signed(TagCountW'(cmd_counted)) -
          $signed(TagCountW'(tag_done));
    end
  end

  lug_skid #(
      .Width($bits(tx_cmd_t))
  ) u_cmd_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_valid_i && cmd_room),
      .in_ready_o (cmd_skid_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(cmd_valid),
      .out_ready_i(cmd_take),
      .out_data_o (cmd)
  );

  lug_skid #(
      .Width($bits(rx_hdr_t))
  ) u_hdr_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hdr_valid_i),
      .in_ready_o (hdr_ready_o),
      .in_data_i  (hdr_i),
      .out_valid_o(hdr_valid),
      .out_ready_i(hdr_take),
      .out_data_o (hdr)
  );

  lug_skid #(
      .Width($bits(qp_state_evt_t))
  ) u_qp_evt_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (qp_evt_valid_i),
      .in_ready_o (qp_evt_ready_o),
      .in_data_i  (qp_evt_i),
      .out_valid_o(qp_evt_valid),
      .out_ready_i(qp_evt_take),
      .out_data_o (qp_evt)
  );

  logic gate_valid;
  logic gate_take;
  gate_evt_t gate;

  lug_skid #(
      .Width($bits(gate_evt_t))
  ) u_gate_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (path_gate_valid_i),
      .in_ready_o (path_gate_ready_o),
      .in_data_i  (path_gate_i),
      .out_valid_o(gate_valid),
      .out_ready_i(gate_take),
      .out_data_o (gate)
  );

  lug_skid #(
      .Width($bits(cfg_req_t))
  ) u_cfg_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cfg_req_valid_i),
      .in_ready_o (cfg_req_ready_o),
      .in_data_i  (cfg_req_i),
      .out_valid_o(cfg_valid),
      .out_ready_i(cfg_take),
      .out_data_o (cfg)
  );

  // block pool and slots
  logic blk_alloc_valid;
  logic [BlkW-1:0] blk_alloc_blk;
  logic blk_alloc;
  logic blk_free;
  logic [BlkW-1:0] blk_free_blk;
  logic [15:0] blocks_used;
  logic bits_re;
  logic [BlkW-1:0] bits_raddr;
  blk_bits_t bits_rdata;
  logic bits_we;
  logic [BlkW-1:0] bits_waddr;
  blk_bits_t bits_wdata;
  logic slot_re;
  logic slot_pair;
  logic [SlotAddrW-1:0] slot_raddr;
  slot_t slot_rdata;
  slot_t [1:0] slot_pair_rdata;
  logic slot_we;
  logic [SlotAddrW-1:0] slot_waddr;
  slot_t slot_wdata;

  lug_tracker_pool u_pool (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_o    (blk_alloc_valid),
      .alloc_blk_o      (blk_alloc_blk),
      .alloc_i          (blk_alloc),
      .free_i           (blk_free),
      .free_blk_i       (blk_free_blk),
      .used_o           (blocks_used),
      .bits_re_i        (bits_re),
      .bits_raddr_i     (bits_raddr),
      .bits_rdata_o     (bits_rdata),
      .bits_we_i        (bits_we),
      .bits_waddr_i     (bits_waddr),
      .bits_wdata_i     (bits_wdata),
      .slot_re_i        (slot_re),
      .slot_pair_i      (slot_pair),
      .slot_raddr_i     (slot_raddr),
      .slot_rdata_o     (slot_rdata),
      .slot_pair_rdata_o(slot_pair_rdata),
      .slot_we_i        (slot_we),
      .slot_waddr_i     (slot_waddr),
      .slot_wdata_i     (slot_wdata)
  );

  // in-flight table
  logic ift_alloc_valid;
  logic [IftW-1:0] ift_alloc_ift;
  logic ift_alloc_fresh;
  logic ift_alloc;
  logic [1:0] ift_free;
  logic [1:0][IftW-1:0] ift_free_ift;
  logic [15:0] entries_used;
  logic live_set;
  logic [IftW-1:0] live_set_ift;
  logic [1:0][IftW-1:0] engine_live_ift;
  logic [1:0] engine_live;
  logic [IftW-1:0] wheel_live_ift;
  logic wheel_live;
  logic ift_re;
  logic static_re;
  logic [IftW-1:0] ift_raddr;
  ift_dyn_t dyn_rdata;
  ift_static_t static_rdata;
  logic dyn_we;
  logic [IftW-1:0] dyn_waddr;
  ift_dyn_t dyn_wdata;
  logic static_we;
  logic [IftW-1:0] static_waddr;
  ift_static_t static_wdata;

  lug_tracker_ift u_ift (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_o (ift_alloc_valid),
      .alloc_ift_o   (ift_alloc_ift),
      .alloc_fresh_o (ift_alloc_fresh),
      .alloc_i       (ift_alloc),
      .free_i        (ift_free),
      .free_ift_i    (ift_free_ift),
      .used_o        (entries_used),
      .live_set_i    (live_set),
      .live_set_ift_i(live_set_ift),
      .engine_ift_i  (engine_live_ift),
      .engine_live_o (engine_live),
      .wheel_ift_i   (wheel_live_ift),
      .wheel_live_o  (wheel_live),
      .state_gen_i   (dyn_wdata.gen),
      .state_psn_i   (static_wdata.psn),
      .rd_en_i       (ift_rd_en_i),
      .rd_idx_i      (ift_rd_idx_i),
      .rd_o          (ift_rd_o),
      .re_i          (ift_re),
      .static_re_i   (static_re),
      .raddr_i       (ift_raddr),
      .dyn_rdata_o   (dyn_rdata),
      .static_rdata_o(static_rdata),
      .dyn_we_i      (dyn_we),
      .dyn_waddr_i   (dyn_waddr),
      .dyn_wdata_i   (dyn_wdata),
      .static_we_i   (static_we),
      .static_waddr_i(static_waddr),
      .static_wdata_i(static_wdata)
  );

  // timer wheel
  logic [TickW-1:0] tick;
  logic pkt_arm_valid;
  logic pkt_arm_ready;
  arm_req_t pkt_arm;
  logic ack_arm_valid;
  logic ack_arm_ready;
  arm_req_t ack_arm;
  logic exp_valid;
  logic exp_take;
  expiry_t expiry;

  lug_tracker_wheel u_wheel (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tick_cycles_i  (glb_i.tick_cycles),
      .tick_o         (tick),
      .pkt_arm_valid_i(pkt_arm_valid),
      .pkt_arm_ready_o(pkt_arm_ready),
      .pkt_arm_i      (pkt_arm),
      .ack_arm_valid_i(ack_arm_valid),
      .ack_arm_ready_o(ack_arm_ready),
      .ack_arm_i      (ack_arm),
      .live_ift_o     (wheel_live_ift),
      .live_i         (wheel_live),
      .exp_valid_o    (exp_valid),
      .exp_ready_i    (exp_take),
      .exp_o          (expiry)
  );

  // block walks for SACKs, errors and releases
  logic job_valid;
  walk_job_t job;
  logic [2:0] job_count;
  walk_job_t active_job;
  logic retire;
  logic walk_valid;
  op_t walk_op;
  logic walk_take;
  logic fg_load;
  logic [QpW-1:0] fg_qp;
  logic [BlkW-1:0] fg_blk;
  logic [PsnW-1:0] fg_start;
  logic [BlockPsns-1:0] fg_frees;
  logic fg_release;
  logic fg_done;
  logic fg_acked;
  logic free_valid;
  op_t free_op;
  logic free_take;

  lug_tracker_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (job_valid),
      .job_i       (job),
      .job_count_o (job_count),
      .job_o       (active_job),
      .retire_i    (retire),
      .walk_valid_o(walk_valid),
      .walk_op_o   (walk_op),
      .walk_take_i (walk_take),
      .fg_load_i   (fg_load),
      .fg_qp_i     (fg_qp),
      .fg_blk_i    (fg_blk),
      .fg_start_i  (fg_start),
      .fg_frees_i  (fg_frees),
      .fg_release_i(fg_release),
      .fg_done_i   (fg_done),
      .fg_acked_i  (fg_acked),
      .free_valid_o(free_valid),
      .free_op_o   (free_op),
      .free_take_i (free_take)
  );

  // retransmit queue
  logic join_valid;
  logic [QpW-1:0] join_qp;
  logic offer_valid;
  op_t offer_op;
  logic offer_take;
  logic offer_done;
  logic found_valid;
  logic fast_valid;
  retx_t retx;
  logic [2:0] fast_count;
  logic decline_valid;
  logic decline_take;
  retx_t decline;

  lug_tracker_retx u_retx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .join_i         (join_valid),
      .join_qp_i      (join_qp),
      .offer_valid_o  (offer_valid),
      .offer_op_o     (offer_op),
      .offer_take_i   (offer_take),
      .offer_done_i   (offer_done),
      .found_valid_i  (found_valid),
      .found_i        (retx),
      .fast_valid_i   (fast_valid),
      .fast_i         (retx),
      .fast_count_o   (fast_count),
      .retx_valid_o   (retx_valid_o),
      .retx_ready_i   (retx_ready_i),
      .retx_decline_i (retx_decline_i),
      .retx_o         (retx_o),
      .decline_valid_o(decline_valid),
      .decline_take_i (decline_take),
      .decline_o      (decline)
  );

  // Retransmits whose packet the framer has finished. Only these events are
  // kept, and the engine takes them ahead of its other sources.
  logic tag_push;
  logic tag_push_ready;
  logic tag_valid;
  logic tag_take;
  logic [QpW-1:0] tag_qp;
  logic tag_drop;

  assign tag_push = RtxHold && tag_valid_i && tag_i.rtx;
  assign tag_drop = tag_push && !tag_push_ready;

  assign tag_done = tag_valid && tag_take;

  lug_fifo #(
      .Depth(TagDepth),
      .Width(QpW)
  ) u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(tag_push),
      .push_ready_o(tag_push_ready),
      .push_data_i (tag_i.qp),
      .pop_valid_o (tag_valid),
      .pop_ready_i (tag_take),
      .pop_data_o  (tag_qp),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lug_tracker_engine u_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (now_i),
      .glb_i            (glb_i),
      .cmd_valid_i      (cmd_valid),
      .cmd_take_o       (cmd_take),
      .cmd_i            (cmd),
      .hdr_valid_i      (hdr_valid),
      .hdr_take_o       (hdr_take),
      .hdr_i            (hdr),
      .qp_evt_valid_i   (qp_evt_valid),
      .qp_evt_take_o    (qp_evt_take),
      .qp_evt_i         (qp_evt),
      .cfg_valid_i      (cfg_valid),
      .cfg_take_o       (cfg_take),
      .cfg_i            (cfg),
      .tag_valid_i      (tag_valid),
      .tag_take_o       (tag_take),
      .tag_qp_i         (tag_qp),
      .tag_drop_i       (tag_drop),
      .rtx_hold_i       (RtxHold),
      .decline_valid_i  (decline_valid),
      .decline_take_o   (decline_take),
      .decline_i        (decline),
      .gate_valid_i     (gate_valid),
      .gate_take_o      (gate_take),
      .gate_i           (gate),
      .exp_valid_i      (exp_valid),
      .exp_take_o       (exp_take),
      .exp_i            (expiry),
      .offer_valid_i    (offer_valid),
      .offer_take_o     (offer_take),
      .offer_op_i       (offer_op),
      .walk_valid_i     (walk_valid),
      .walk_take_o      (walk_take),
      .walk_op_i        (walk_op),
      .free_valid_i     (free_valid),
      .free_take_o      (free_take),
      .free_op_i        (free_op),
      .job_valid_o      (job_valid),
      .job_o            (job),
      .job_count_i      (job_count),
      .active_job_i     (active_job),
      .retire_o         (retire),
      .fg_load_o        (fg_load),
      .fg_qp_o          (fg_qp),
      .fg_blk_o         (fg_blk),
      .fg_start_o       (fg_start),
      .fg_frees_o       (fg_frees),
      .fg_release_o     (fg_release),
      .fg_done_o        (fg_done),
      .fg_acked_o       (fg_acked),
      .join_o           (join_valid),
      .join_qp_o        (join_qp),
      .offer_done_o     (offer_done),
      .found_valid_o    (found_valid),
      .fast_valid_o     (fast_valid),
      .retx_o           (retx),
      .fast_count_i     (fast_count),
      .tick_i           (tick),
      .pkt_arm_valid_o  (pkt_arm_valid),
      .pkt_arm_ready_i  (pkt_arm_ready),
      .pkt_arm_o        (pkt_arm),
      .ack_arm_valid_o  (ack_arm_valid),
      .ack_arm_ready_i  (ack_arm_ready),
      .ack_arm_o        (ack_arm),
      .blk_alloc_valid_i(blk_alloc_valid),
      .blk_alloc_i      (blk_alloc_blk),
      .blk_alloc_o      (blk_alloc),
      .blk_free_o       (blk_free),
      .blk_free_blk_o   (blk_free_blk),
      .blocks_used_i    (blocks_used),
      .bits_re_o        (bits_re),
      .bits_raddr_o     (bits_raddr),
      .bits_rdata_i     (bits_rdata),
      .bits_we_o        (bits_we),
      .bits_waddr_o     (bits_waddr),
      .bits_wdata_o     (bits_wdata),
      .slot_re_o        (slot_re),
      .slot_pair_o      (slot_pair),
      .slot_raddr_o     (slot_raddr),
      .slot_rdata_i     (slot_rdata),
      .slot_pair_rdata_i(slot_pair_rdata),
      .slot_we_o        (slot_we),
      .slot_waddr_o     (slot_waddr),
      .slot_wdata_o     (slot_wdata),
      .ift_alloc_valid_i(ift_alloc_valid),
      .ift_alloc_i      (ift_alloc_ift),
      .ift_alloc_fresh_i(ift_alloc_fresh),
      .ift_alloc_o      (ift_alloc),
      .ift_free_o       (ift_free),
      .ift_free_ift_o   (ift_free_ift),
      .entries_used_i   (entries_used),
      .live_set_o       (live_set),
      .live_set_ift_o   (live_set_ift),
      .live_ift_o       (engine_live_ift),
      .live_i           (engine_live),
      .ift_re_o         (ift_re),
      .static_re_o      (static_re),
      .ift_raddr_o      (ift_raddr),
      .dyn_rdata_i      (dyn_rdata),
      .static_rdata_i   (static_rdata),
      .dyn_we_o         (dyn_we),
      .dyn_waddr_o      (dyn_waddr),
      .dyn_wdata_o      (dyn_wdata),
      .static_we_o      (static_we),
      .static_waddr_o   (static_waddr),
      .static_wdata_o   (static_wdata),
      .edge_valid_o     (edge_evt_valid_o),
      .edge_ready_i     (edge_evt_ready_i),
      .edge_o           (edge_evt_o),
      .release_valid_o  (release_valid_o),
      .release_ready_i  (release_ready_i),
      .release_o        (release_o),
      .ctrl_valid_o     (ctrl_valid_o),
      .ctrl_ready_i     (ctrl_ready_i),
      .ctrl_o           (ctrl_o),
      .placed_valid_o   (placed_evt_valid_o),
      .placed_ready_i   (placed_evt_ready_i),
      .placed_o         (placed_evt_o),
      .ack_valid_o      (ack_evt_valid_o),
      .ack_ready_i      (ack_evt_ready_i),
      .ack_o            (ack_evt_o),
      .path_valid_o     (path_evt_valid_o),
      .path_ready_i     (path_evt_ready_i),
      .path_o           (path_evt_o),
      .err_valid_o      (err_valid_o),
      .err_ready_i      (err_ready_i),
      .err_o            (err_o),
      .cfg_rsp_valid_o  (cfg_rsp_valid_o),
      .cfg_rsp_o        (cfg_rsp_o),
      .ift_ret_o        (ift_ret_o),
      .blk_ret_o        (blk_ret_o)
  );

  `LUG_ASSERT_KNOWN(cmd_valid_known, cmd_valid_i)
  `LUG_ASSERT_KNOWN(hdr_valid_known, hdr_valid_i)
  `LUG_ASSERT_HANDSHAKE(retx_hold, retx_valid_o, retx_ready_i || retx_decline_i, retx_o)
  `LUG_ASSERT_HANDSHAKE(edge_hold, edge_evt_valid_o, edge_evt_ready_i, edge_evt_o)
  `LUG_ASSERT_HANDSHAKE(release_hold, release_valid_o, release_ready_i, release_o)
  `LUG_ASSERT_HANDSHAKE(ctrl_hold, ctrl_valid_o, ctrl_ready_i, ctrl_o)
  `LUG_ASSERT_HANDSHAKE(placed_hold, placed_evt_valid_o, placed_evt_ready_i, placed_evt_o)
  `LUG_ASSERT_HANDSHAKE(ack_hold, ack_evt_valid_o, ack_evt_ready_i, ack_evt_o)
  `LUG_ASSERT_HANDSHAKE(path_hold, path_evt_valid_o, path_evt_ready_i, path_evt_o)
  `LUG_ASSERT_HANDSHAKE(err_hold, err_valid_o, err_ready_i, err_o)
  `LUG_ASSERT(credits_one_per_cycle, ift_ret_o <= 2'd1 && blk_ret_o <= 2'd1)
  `LUG_ASSERT(tag_never_dropped, !tag_drop)
  `LUG_ASSERT(tag_credit_bounded, tag_credit_q >= TagCreditLow && tag_credit_q <= TagCreditHigh)
  `LUG_ASSERT(decline_only_of_offer, !retx_decline_i || retx_valid_o)
  `LUG_ASSERT(decline_not_taken, !(retx_decline_i && retx_ready_i))

endmodule
