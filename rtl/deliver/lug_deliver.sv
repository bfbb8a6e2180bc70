`include "lug_assert.svh"

module lug_deliver
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;
  import lug_deliver_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    // arrivals carry the receive timestamps of the parser
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [TsW-1:0] now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input glb_cfg_t           glb_i,

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic    hdr_valid_i,
    output logic    hdr_ready_o,
    input  rx_hdr_t hdr_i,

    output logic                  rxb_rd_valid_o,
    output logic [ PlaneIdxW-1:0] rxb_rd_plane_o,
    output logic [RxBufLineW-1:0] rxb_rd_line_o,
    input  logic [       DpW-1:0] rxb_rd_data_i,

    output logic [NumPlanes-1:0]                   rxb_free_valid_o,
    output logic [NumPlanes-1:0][RxLineCountW-1:0] rxb_free_lines_o,

    output logic     arrival_valid_o,
    input  logic     arrival_ready_i,
    output arrival_t arrival_o,

    input  logic                snap_req_valid_i,
    output logic                snap_req_ready_o,
    input  logic      [QpW-1:0] snap_req_qp_i,
    input  logic                snap_req_probe_i,
    output logic                snap_valid_o,
    output snapshot_t           snap_o,

    output logic      resp_cpl_valid_o,
    input  logic      resp_cpl_ready_i,
    output resp_cpl_t resp_cpl_o,

    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_req_t err_o,

    output logic [    HostIdW-1:0] m_axi_awid_o,
    output logic [   AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [            7:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic [            3:0] m_axi_awcache_o,
    output logic [            2:0] m_axi_awprot_o,
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [  HostDataW-1:0] m_axi_wdata_o,
    output logic [HostDataW/8-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    // a single ID is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    HostIdW-1:0] m_axi_bid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [            1:0] m_axi_bresp_i,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o
);

  localparam int unsigned ArrDepth = 16;
  localparam int unsigned ArrInFlight = 6;

  // block pool
  logic [WinSlots-1:0][BlkW-1:0] stash;
  logic [StashW-1:0] stash_count;
  logic [StashW-1:0] take;
  logic release_valid;
  dl_release_t release_data;
  logic release_room;
  logic [PoolCountW-1:0] pool_free;
  logic [PoolCountW-1:0] pool_used;

  lug_deliver_pool u_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stash_o        (stash),
      .stash_count_o  (stash_count),
      .take_i         (take),
      .release_valid_i(release_valid),
      .release_i      (release_data),
      .release_room_o (release_room),
      .free_o         (pool_free),
      .used_o         (pool_used)
  );

  // main pipeline
  logic [CfgRowW-1:0] unit_row;
  logic unit_load;
  logic [CfgRowW-1:0] unit_wdata;
  logic phase;
  logic pl_req;
  logic pl_we;
  logic [QpW-1:0] pl_qp;
  dl_placed_t pl_wdata;
  logic ring_we;
  dl_ring_t ring_wdata;
  dl_placed_t pl_rdata;
  logic pass_we;
  logic [QpW-1:0] pass_qp;
  dl_placed_t pass_row;
  logic rec_we;
  logic [ImmRecW-1:0] rec_addr;
  dl_rec_t rec_data;
  logic walk;
  dl_ring_t walk_ring;
  logic walk_busy;
  logic mark_valid;
  dl_mark_t mark;
  logic mark_room;
  logic cmd_valid;
  dl_cmd_t cmd;
  logic cmd_room;
  logic main_arr_valid;
  arrival_t main_arr;
  logic main_arr_room;
  logic [UnitCounters-1:0] pipe_inc;
  logic [7:0] bp_level;

  lug_deliver_pipe u_pipe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .glb_i           (glb_i),
      .cfg_req_valid_i (cfg_req_valid_i),
      .cfg_req_ready_o (cfg_req_ready_o),
      .cfg_req_i       (cfg_req_i),
      .cfg_rsp_valid_o (cfg_rsp_valid_o),
      .cfg_rsp_o       (cfg_rsp_o),
      .unit_row_i      (unit_row),
      .unit_load_o     (unit_load),
      .unit_wdata_o    (unit_wdata),
      .qp_evt_valid_i  (qp_evt_valid_i),
      .qp_evt_ready_o  (qp_evt_ready_o),
      .qp_evt_i        (qp_evt_i),
      .hdr_valid_i     (hdr_valid_i),
      .hdr_ready_o     (hdr_ready_o),
      .hdr_i           (hdr_i),
      .snap_req_valid_i(snap_req_valid_i),
      .snap_req_ready_o(snap_req_ready_o),
      .snap_req_qp_i   (snap_req_qp_i),
      .snap_req_probe_i(snap_req_probe_i),
      .snap_valid_o    (snap_valid_o),
      .snap_o          (snap_o),
      .phase_o         (phase),
      .stash_i         (stash),
      .stash_count_i   (stash_count),
      .take_o          (take),
      .release_valid_o (release_valid),
      .release_o       (release_data),
      .release_room_i  (release_room),
      .pool_free_i     (pool_free),
      .pl_req_o        (pl_req),
      .pl_we_o         (pl_we),
      .pl_qp_o         (pl_qp),
      .pl_wdata_o      (pl_wdata),
      .ring_we_o       (ring_we),
      .ring_wdata_o    (ring_wdata),
      .pl_rdata_i      (pl_rdata),
      .pass_we_i       (pass_we),
      .pass_qp_i       (pass_qp),
      .pass_row_i      (pass_row),
      .rec_we_o        (rec_we),
      .rec_addr_o      (rec_addr),
      .rec_data_o      (rec_data),
      .walk_o          (walk),
      .walk_ring_o     (walk_ring),
      .walk_busy_i     (walk_busy),
      .mark_valid_o    (mark_valid),
      .mark_o          (mark),
      .mark_room_i     (mark_room),
      .cmd_valid_o     (cmd_valid),
      .cmd_o           (cmd),
      .cmd_room_i      (cmd_room),
      .arr_valid_o     (main_arr_valid),
      .arr_o           (main_arr),
      .arr_room_i      (main_arr_room),
      .bp_level_i      (bp_level),
      .unit_inc_o      (pipe_inc)
  );

  // placement writes
  logic burst_valid;
  dl_burst_t burst;
  logic burst_pop;
  logic burst_issued;

  lug_deliver_write u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (cmd_valid),
      .cmd_i           (cmd),
      .cmd_room_o      (cmd_room),
      .rxb_rd_valid_o  (rxb_rd_valid_o),
      .rxb_rd_plane_o  (rxb_rd_plane_o),
      .rxb_rd_line_o   (rxb_rd_line_o),
      .rxb_rd_data_i   (rxb_rd_data_i),
      .rxb_free_valid_o(rxb_free_valid_o),
      .rxb_free_lines_o(rxb_free_lines_o),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .burst_valid_o   (burst_valid),
      .burst_o         (burst),
      .burst_pop_i     (burst_pop),
      .burst_issued_o  (burst_issued)
  );

  // placed-through PSNs, WriteIMM completions and placement errors
  logic eng_arr_valid;
  logic eng_arr_ready;
  arrival_t eng_arr;
  logic [UnitCounters-1:0] placed_inc;

  lug_deliver_placed u_placed (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase),
      .pl_req_i        (pl_req),
      .pl_we_i         (pl_we),
      .pl_qp_i         (pl_qp),
      .pl_wdata_i      (pl_wdata),
      .ring_we_i       (ring_we),
      .ring_wdata_i    (ring_wdata),
      .pl_rdata_o      (pl_rdata),
      .pass_we_o       (pass_we),
      .pass_qp_o       (pass_qp),
      .pass_row_o      (pass_row),
      .rec_we_i        (rec_we),
      .rec_addr_i      (rec_addr),
      .rec_data_i      (rec_data),
      .walk_i          (walk),
      .walk_ring_i     (walk_ring),
      .walk_busy_o     (walk_busy),
      .mark_valid_i    (mark_valid),
      .mark_i          (mark),
      .mark_room_o     (mark_room),
      .bvalid_i        (m_axi_bvalid_i),
      .bresp_i         (m_axi_bresp_i),
      .bready_o        (m_axi_bready_o),
      .burst_valid_i   (burst_valid),
      .burst_i         (burst),
      .burst_pop_o     (burst_pop),
      .resp_cpl_valid_o(resp_cpl_valid_o),
      .resp_cpl_ready_i(resp_cpl_ready_i),
      .resp_cpl_o      (resp_cpl_o),
      .err_valid_o     (err_valid_o),
      .err_ready_i     (err_ready_i),
      .err_o           (err_o),
      .arr_valid_o     (eng_arr_valid),
      .arr_ready_i     (eng_arr_ready),
      .arr_o           (eng_arr),
      .unit_inc_o      (placed_inc)
  );

  // arrivals: the pipeline's queue first, then the engine's
  logic main_push_ready;
  logic main_head_valid;
  logic main_head_ready;
  arrival_t main_head;
  logic [$clog2(ArrDepth+1)-1:0] main_count;
  logic out_valid_q;
  arrival_t out_q;
  logic out_load;

  lug_fifo #(
      .Depth(ArrDepth),
      .Width($bits(arrival_t))
  ) u_arrivals (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(main_arr_valid && main_push_ready),
      .push_ready_o(main_push_ready),
      .push_data_i (main_arr),
      .pop_valid_o (main_head_valid),
      .pop_ready_i (main_head_ready),
      .pop_data_o  (main_head),
      .count_o     (main_count)
  );

  assign main_arr_room = 32'(main_count) + ArrInFlight <= ArrDepth;
  assign out_load = !out_valid_q || arrival_ready_i;
  assign main_head_ready = out_load && main_head_valid;
  assign eng_arr_ready = out_load && !main_head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= main_head_valid || eng_arr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= main_head_valid ? main_head : eng_arr;
    end
  end

  assign arrival_valid_o = out_valid_q;
  assign arrival_o = out_q;

  // backpressure level
  localparam int unsigned StallW = 8;
  localparam int unsigned NoBufHold = 4096;

  logic [$clog2(BurstDepth+1)-1:0] writes_q;
  logic [StallW-1:0] stall_q;
  logic [$clog2(NoBufHold)-1:0] no_buf_q;
  logic hdr_wait;
  logic [1:0] pool_level;
  logic [1:0] write_level;
  logic [1:0] hdr_level;
  logic [1:0] level;
  logic [PoolCountW+2:0] reserve;

  assign hdr_wait = hdr_valid_i && !hdr_ready_o;
  assign reserve = (PoolCountW + 3)'(glb_i.mpr_reserve_blocks);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
      stall_q  <= '0;
      no_buf_q <= '0;
      bp_level <= '0;
    end else begin
      writes_q <= writes_q + ($bits(writes_q))'(burst_issued) - ($bits(writes_q))'(burst_pop);
      if (hdr_wait && stall_q != '1) begin
        stall_q <= stall_q + 1'b1;
      end else if (!hdr_wait && stall_q != '0) begin
        stall_q <= stall_q - 1'b1;
      end
      if (hdr_valid_i && hdr_ready_o && hdr_i.no_buf) begin
        no_buf_q <= '1;
      end else if (no_buf_q != '0) begin
        no_buf_q <= no_buf_q - 1'b1;
      end
      bp_level <= 8'(level);
    end
  end

  // pool free against the reserve, writes near the burst limit, headers waiting or refused
  always_comb begin
    pool_level = 2'd0;
    if ((PoolCountW + 3)'(pool_free) <= reserve) begin
      pool_level = 2'd3;
    end else if ((PoolCountW + 3)'(pool_free) < (reserve << 1)) begin
      pool_level = 2'd2;
    end else if ((PoolCountW + 3)'(pool_free) < (reserve << 2)) begin
      pool_level = 2'd1;
    end
    write_level = 2'd0;
    if (32'(writes_q) >= BurstDepth - BurstDepth / 16) begin
      write_level = 2'd3;
    end else if (32'(writes_q) >= BurstDepth - BurstDepth / 8) begin
      write_level = 2'd2;
    end else if (32'(writes_q) >= BurstDepth - BurstDepth / 4) begin
      write_level = 2'd1;
    end
    hdr_level = stall_q[StallW-1-:2];
    if (no_buf_q != '0) begin
      hdr_level = 2'd3;
    end
    level = pool_level;
    if (write_level > level) begin
      level = write_level;
    end
    if (hdr_level > level) begin
      level = hdr_level;
    end
  end

  // unit statistics row, saturating; the first word is the pool occupancy
  logic [UnitCounters-1:1][31:0] unit_q;
  logic [UnitCounters-1:0] unit_inc;

  assign unit_inc = pipe_inc | placed_inc | (UnitCounters'(burst_issued) << UstBursts);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q <= '0;
    end else begin
      for (int unsigned c = 1; c < UnitCounters; c++) begin
        if (unit_load) begin
          unit_q[c] <= unit_wdata[32*c+:32];
        end else if (unit_inc[c] && unit_q[c] != '1) begin
          unit_q[c] <= unit_q[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    unit_row = '0;
    unit_row[31:0] = 32'(pool_used);
    for (int unsigned c = 1; c < UnitCounters; c++) begin
      unit_row[32*c+:32] = unit_q[c];
    end
  end

  `LUG_ASSERT_KNOWN(control_known, {hdr_valid_i, snap_req_valid_i, arrival_ready_i})
  `LUG_ASSERT(main_arrival_taken, !main_arr_valid || main_push_ready)
  `LUG_ASSERT(writes_counted, !(burst_pop && writes_q == '0 && !burst_issued))
  `LUG_ASSERT_HANDSHAKE(arrival_hold, arrival_valid_o, arrival_ready_i, arrival_o)

  // A copy of the placed-through rows, fed from the port of their RAM, is kept for the checks
  // only. In S5 the row a snapshot or statistics read carries must hold every write up to S0 + 4,
  // because an arrival pushed by a later write reaches the feedback engine after the snapshot.
`ifndef SYNTHESIS
  dl_placed_t check_rows_q[NumQp];
  logic [NumQp-1:0] check_known_q;
  logic check_read;
  logic [QpW-1:0] check_qp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_known_q <= '0;
    end else if (u_placed.row_req && u_placed.row_we) begin
      check_known_q[u_placed.row_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_placed.row_req && u_placed.row_we) begin
      check_rows_q[u_placed.row_addr] <= u_placed.row_wdata;
    end
  end

  assign check_qp = u_pipe.s5_q.qp;
  assign check_read = u_pipe.s5_valid_q && u_pipe.s5_q.op inside {DlSnap, DlStatRead} &&
      check_known_q[check_qp];

  `LUG_ASSERT(carried_row_current, !check_read || u_pipe.s5_placed_q == check_rows_q[check_qp])
`endif

endmodule
