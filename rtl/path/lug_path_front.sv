`include "lug_assert.svh"

module lug_path_front
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // tick length and plane enables only
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumPlanes-1:0] plane_up_i,
    input logic [NumPlanes-1:0] egress_high_i,

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  tx_cmd_t cmd_i,

    input  logic      trk_evt_valid_i,
    output logic      trk_evt_ready_o,
    input  path_evt_t trk_evt_i,
    input  logic      cc_evt_valid_i,
    output logic      cc_evt_ready_o,
    input  path_evt_t cc_evt_i,

    input  logic    hdr_valid_i,
    output logic    hdr_ready_o,
    input  rx_hdr_t hdr_i,

    // room in the output queues
    input logic cmd_room_i,
    input logic gate_room_i,
    input logic ctrl_room_i,

    // held configuration request, decoded
    input logic                cfg_rows_i,
    input logic [     QpW-1:0] cfg_qp_i,
    input logic [   PathW-1:0] cfg_path_i,
    input logic                cfg_hash_read_i,
    input logic [PeerSetW-1:0] cfg_gid_set_i,
    input logic [PeerSetW-1:0] loc_set_i,

    // background work
    input  logic                 probe_valid_i,
    input  logic [      QpW-1:0] probe_qp_i,
    input  logic                 ps_valid_i,
    input  logic [    PeerW-1:0] ps_peer_i,
    input  logic [PlaneIdxW-1:0] ps_plane_i,
    input  logic                 ps_send_i,
    input  logic                 walk_valid_i,
    input  logic [      QpW-1:0] walk_qp_i,
    output logic                 probe_pop_o,
    output logic                 ps_take_o,
    output logic                 walk_pop_o,

    // held request and header
    input  logic     cfg_done_i,
    input  logic     hdr_done_i,
    output cfg_req_t cfg_o,
    output rx_hdr_t  hdr_o,

    // registered inputs and the tick count
    output logic [    TickW-1:0] tick_o,
    output logic [NumPlanes-1:0] local_up_o,
    output logic [NumPlanes-1:0] egress_high_o,

    // held commands
    input  logic    hold_pop_i,
    output logic    hold_valid_o,
    output tx_cmd_t hold_cmd_o,

    // stage 3 writes
    input logic          [     QpW-1:0] wb_qp_i,
    input logic          [PeerSetW-1:0] wb_set_i,
    input logic                         row_we_i,
    input path_row_t                    row_wdata_i,
    input logic                         meta_we_i,
    input path_meta_t                   meta_wdata_i,
    input logic                         stats_we_i,
    input plane_counts_t                stats_wdata_i,
    input logic                         hash_we_i,
    input peer_set_t                    hash_wdata_i,

    // stage 1 operation and its reads
    output logic                         s1_valid_o,
    output path_op_t                     s1_o,
    output logic          [PeerSetW-1:0] s1_set_o,
    output path_meta_t                   meta_rdata_o,
    output path_row_t                    row_rdata_o,
    output plane_counts_t                stats_rdata_o,
    output peer_set_t                    hash_rdata_o
);

  localparam int unsigned HoldDepth = 4;

  logic even;
  logic issue;
  path_op_t op;
  tx_cmd_t cmd;
  logic rows_read;
  logic hash_read;
  logic [PeerSetW-1:0] hash_addr;
  logic [PeerSetW-1:0] cfg_set_q;
  logic s1_valid_q;
  path_op_t s1_q;
  logic [PeerSetW-1:0] s1_set_q;

  // inputs from other units' registers are registered again, so that they
  // reach the selection and the tick logic early in the cycle
  logic [15:0] tick_cycles_q;
  logic [15:0] tick_div_q;
  logic [TickW-1:0] tick_q;
  logic [NumPlanes-1:0] local_up_q;
  logic [NumPlanes-1:0] egress_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_cycles_q <= '0;
      local_up_q    <= '0;
      egress_high_q <= '0;
    end else begin
      tick_cycles_q <= glb_i.tick_cycles;
      local_up_q    <= plane_up_i & glb_i.plane_enable;
      egress_high_q <= egress_high_i;
    end
  end

  assign local_up_o    = local_up_q;
  assign egress_high_o = egress_high_q;

  // ticks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_div_q <= '0;
      tick_q     <= '0;
    end else if (tick_div_q + 16'd1 >= tick_cycles_q) begin
      tick_div_q <= '0;
      tick_q     <= tick_q + 1'b1;
    end else begin
      tick_div_q <= tick_div_q + 16'd1;
    end
  end

  assign tick_o = tick_q;

  // issue
  lug_path_issue u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_req_valid_i(cfg_req_valid_i),
      .cfg_req_ready_o(cfg_req_ready_o),
      .cfg_req_i      (cfg_req_i),
      .qp_evt_valid_i (qp_evt_valid_i),
      .qp_evt_ready_o (qp_evt_ready_o),
      .qp_evt_i       (qp_evt_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .trk_evt_valid_i(trk_evt_valid_i),
      .trk_evt_ready_o(trk_evt_ready_o),
      .trk_evt_i      (trk_evt_i),
      .cc_evt_valid_i (cc_evt_valid_i),
      .cc_evt_ready_o (cc_evt_ready_o),
      .cc_evt_i       (cc_evt_i),
      .hdr_valid_i    (hdr_valid_i),
      .hdr_ready_o    (hdr_ready_o),
      .hdr_i          (hdr_i),
      .cmd_room_i     (cmd_room_i),
      .gate_room_i    (gate_room_i),
      .ctrl_room_i    (ctrl_room_i),
      .cfg_rows_i     (cfg_rows_i),
      .cfg_qp_i       (cfg_qp_i),
      .cfg_path_i     (cfg_path_i),
      .probe_valid_i  (probe_valid_i),
      .probe_qp_i     (probe_qp_i),
      .ps_valid_i     (ps_valid_i),
      .ps_peer_i      (ps_peer_i),
      .ps_plane_i     (ps_plane_i),
      .ps_send_i      (ps_send_i),
      .walk_valid_i   (walk_valid_i),
      .walk_qp_i      (walk_qp_i),
      .cfg_done_i     (cfg_done_i),
      .hdr_done_i     (hdr_done_i),
      .even_o         (even),
      .issue_o        (issue),
      .op_o           (op),
      .cmd_o          (cmd),
      .probe_pop_o    (probe_pop_o),
      .ps_take_o      (ps_take_o),
      .walk_pop_o     (walk_pop_o),
      .cfg_o          (cfg_o),
      .hdr_o          (hdr_o)
  );

  // commands wait beside the pipeline
  logic hold_push_ready;

  lug_fifo #(
      .Depth(HoldDepth),
      .Width($bits(tx_cmd_t))
  ) u_hold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(issue && op.kind == PopCmd),
      .push_ready_o(hold_push_ready),
      .push_data_i (cmd),
      .pop_valid_o (hold_valid_o),
      .pop_ready_i (hold_pop_i),
      .pop_data_o  (hold_cmd_o),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Rows are read in the even cycle an operation issues and written in the odd
  // cycle of its stage 3, so a single port serves one slot every two cycles.
  // The cycle, not the late write decision, selects the address.
  assign rows_read = issue && op.rows;
  assign hash_read = issue && (op.kind == PopPsRx || (op.kind == PopCfg && cfg_hash_read_i));

  // The held request's GID set is registered, and the request issues no
  // earlier than the cycle after it was taken. Only the request itself can
  // move a peer between sets.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_set_q <= '0;
    end else begin
      cfg_set_q <= (cfg_o.write && cfg_o.wdata[0]) ? cfg_gid_set_i : loc_set_i;
    end
  end

  always_comb begin
    hash_addr = peer_hash(hdr_o.src_gid);
    if (op.kind == PopCfg) begin
      hash_addr = cfg_set_q;
    end
  end

  // row memories
  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(path_meta_t))
  ) u_meta (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rows_read || meta_we_i),
      .we_i   (meta_we_i),
      .addr_i (even ? op.qp : wb_qp_i),
      .wdata_i(meta_wdata_i),
      .rdata_o(meta_rdata_o)
  );

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(path_row_t))
  ) u_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rows_read || row_we_i),
      .we_i   (row_we_i),
      .addr_i (even ? op.qp : wb_qp_i),
      .wdata_i(row_wdata_i),
      .rdata_o(row_rdata_o)
  );

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(plane_counts_t))
  ) u_stats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rows_read || stats_we_i),
      .we_i   (stats_we_i),
      .addr_i (even ? op.qp : wb_qp_i),
      .wdata_i(stats_wdata_i),
      .rdata_o(stats_rdata_o)
  );

  lug_ram_sp #(
      .Depth(PeerSets),
      .Width($bits(peer_set_t))
  ) u_hash (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (hash_read || hash_we_i),
      .we_i   (hash_we_i),
      .addr_i (even ? hash_addr : wb_set_i),
      .wdata_i(hash_wdata_i),
      .rdata_o(hash_rdata_o)
  );

  // stage 1 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_q     <= op;
      s1_set_q <= hash_addr;
    end
  end

  assign s1_valid_o = s1_valid_q;
  assign s1_o       = s1_q;
  assign s1_set_o   = s1_set_q;

  `LUG_ASSERT(rows_read_in_even_cycle, !rows_read || even)
  `LUG_ASSERT(rows_written_in_odd_cycle, !(row_we_i || meta_we_i || stats_we_i) || !even)
  `LUG_ASSERT(hash_no_collision, !(hash_read && hash_we_i))
  `LUG_ASSERT(hash_written_in_odd_cycle, !hash_we_i || !even)
  `LUG_ASSERT(hold_room, !(issue && op.kind == PopCmd) || hold_push_ready)
  `LUG_ASSERT_KNOWN(issue_known, issue)

endmodule
