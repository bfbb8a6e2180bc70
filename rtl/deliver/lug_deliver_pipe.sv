`include "lug_assert.svh"

module lug_deliver_pipe
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;
  import lug_deliver_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // ticks, codepoints and the MPR settings are read
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t glb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                   cfg_req_valid_i,
    output logic                   cfg_req_ready_o,
    // the unit field was decoded upstream
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_req_t               cfg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   cfg_rsp_valid_o,
    output cfg_rsp_t               cfg_rsp_o,
    input  logic     [CfgRowW-1:0] unit_row_i,
    output logic                   unit_load_o,
    output logic     [CfgRowW-1:0] unit_wdata_o,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic    hdr_valid_i,
    output logic    hdr_ready_o,
    // the pipeline keeps the fields of data packets only
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_hdr_t hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                snap_req_valid_i,
    output logic                snap_req_ready_o,
    input  logic      [QpW-1:0] snap_req_qp_i,
    input  logic                snap_req_probe_i,
    output logic                snap_valid_o,
    output snapshot_t           snap_o,

    // even cycles (low) belong to S0
    output logic phase_o,

    // block pool
    input  logic        [  WinSlots-1:0][BlkW-1:0] stash_i,
    input  logic        [    StashW-1:0]           stash_count_i,
    output logic        [    StashW-1:0]           take_o,
    output logic                                   release_valid_o,
    output dl_release_t                            release_o,
    input  logic                                   release_room_i,
    input  logic        [PoolCountW-1:0]           pool_free_i,

    // placed-through rows and WriteIMM rings
    output logic                 pl_req_o,
    output logic                 pl_we_o,
    output logic       [QpW-1:0] pl_qp_o,
    output dl_placed_t           pl_wdata_o,
    output logic                 ring_we_o,
    output dl_ring_t             ring_wdata_o,
    input  dl_placed_t           pl_rdata_i,
    input  logic                 pass_we_i,
    input  logic       [QpW-1:0] pass_qp_i,
    input  dl_placed_t           pass_row_i,

    output logic                   rec_we_o,
    output logic     [ImmRecW-1:0] rec_addr_o,
    output dl_rec_t                rec_data_o,
    output logic                   walk_o,
    output dl_ring_t               walk_ring_o,
    input  logic                   walk_busy_i,

    // outputs of S5
    output logic     mark_valid_o,
    output dl_mark_t mark_o,
    input  logic     mark_room_i,
    output logic     cmd_valid_o,
    output dl_cmd_t  cmd_o,
    input  logic     cmd_room_i,
    output logic     arr_valid_o,
    output arrival_t arr_o,
    input  logic     arr_room_i,

    input logic [7:0] bp_level_i,

    output logic [UnitCounters-1:0] unit_inc_o
);

  // S0
  logic phase;
  logic issue;
  logic room;
  logic cfg_write;
  logic [CfgRowW-1:0] cfg_wdata;
  logic [15:0] tick_q;
  dl_ctx_t cfg_ctx;

  // stage valids
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  logic s5_valid_q;
  // every stage register carries the whole operation; each stage reads a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  dl_stage_t s0;
  dl_stage_t s1_q;
  dl_stage_t s2_q;
  dl_stage_t s3_q;
  dl_stage_t s4_q;
  dl_stage_t s5_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pipe_empty;



  assign pipe_empty = !(s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || s5_valid_q);
  assign room = cmd_room_i && mark_room_i && arr_room_i && release_room_i;
  assign phase_o = phase;

  lug_deliver_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .glb_i           (glb_i),
      .cfg_req_valid_i (cfg_req_valid_i),
      .cfg_req_ready_o (cfg_req_ready_o),
      .cfg_req_i       (cfg_req_i),
      .cfg_done_i      (cfg_rsp_valid_o),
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
      .room_i          (room),
      .pipe_empty_i    (pipe_empty),
      .walk_busy_i     (walk_busy_i),
      .phase_o         (phase),
      .issue_o         (issue),
      .op_o            (s0),
      .cfg_ctx_o       (cfg_ctx),
      .cfg_write_o     (cfg_write),
      .cfg_wdata_o     (cfg_wdata),
      .tick_o          (tick_q)
  );


  // state and context rows; S0 reads on even cycles, S5 writes on odd ones
  dl_state_t state_rdata;
  dl_ctx_t ctx_rdata;
  logic state_we;
  dl_state_t fin_row;

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(dl_state_t))
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (issue || state_we),
      .we_i   (state_we),
      .addr_i (state_we ? s5_q.qp : s0.qp),
      .wdata_i(fin_row),
      .rdata_o(state_rdata)
  );

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(dl_ctx_t))
  ) u_ctx (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (issue && s0.op != DlCfgAnswer),
      .we_i   (s0.op == DlQpcWrite),
      .addr_i (s0.qp),
      .wdata_i(cfg_ctx),
      .rdata_o(ctx_rdata)
  );

  // pipeline registers
  dl_state_t s2_row_q;
  dl_ctx_t s2_ctx_q;
  dl_placed_t s2_placed_q;
  logic [64:0] s2_offset_q;
  dl_ctx_t s3_ctx_q;
  dl_state_t s3_row_q;
  dl_placed_t s3_placed_q;
  logic s3_access_q;
  logic [BlkW-1:0] s3_rd1_addr_q;
  dl_placed_t s4_placed_q;
  dl_ctx_t s4_ctx_q;
  // the floor is read by the placed engine only
  /* verilator lint_off UNUSEDSIGNAL */
  dl_placed_t s5_placed_q;
  /* verilator lint_on UNUSEDSIGNAL */
  dl_ctx_t s5_ctx_q;

  // placed-through rows, ahead of the placed engine; QpReady writes its row in S2, where the
  // state row gives the QP's mark count
  logic ready_write;

  // QpError leaves the row alone, so the placed-through PSN that later SACKs report never moves
  // back
  always_comb begin
    ready_write = s2_valid_q && s2_q.op == DlReady;
    pl_req_o = (issue && s0.op inside {DlSnap, DlStatRead, DlReset}) || ready_write;
    pl_we_o = ready_write || s0.op == DlReset;
    pl_qp_o = ready_write ? s2_q.qp : s0.qp;
    pl_wdata_o = '0;
    if (ready_write) begin
      pl_wdata_o.placed = s2_q.pkt.psn;
      pl_wdata_o.mark_floor = ready_marks(s2_q.used, s2_row_q.marks);
    end else begin
      pl_wdata_o.failed = 1'b1;
    end
    ring_we_o = issue && s0.op == DlQpcWrite;
    ring_wdata_o = '{base: cfg_ctx.imm_ring_base, log2: cfg_ctx.imm_ring_log2};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  // The placed engine pushes a move's arrival in the cycle it writes the row,
  // and the feedback engine can take that arrival two cycles later, while it
  // counts every arrival taken up to the snapshot's return (S0 + 6) as
  // reported. A write in S1 is therefore passed on to the carried row. The
  // engine writes on odd cycles, three cycles after a pass starts, and no pass
  // starts in the S0 slot whose row read this is, so the next write comes in
  // S5 and its arrival after the snapshot.
  dl_placed_t s1_placed;

  always_comb begin
    s1_placed = pl_rdata_i;
    if (pass_we_i && pass_qp_i == s1_q.qp) begin
      s1_placed = pass_row_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= s0;
    s2_q <= s1_q;
    s3_q <= s2_q;
    s4_q <= s3_q;
    s5_q <= s4_q;
    // S1: capture the rows; the window offset starts here
    s2_row_q <= state_rdata;
    s2_ctx_q <= ctx_rdata;
    s2_placed_q <= s1_placed;
    s2_offset_q <= {1'b0, s1_q.pkt.va} - {1'b0, ctx_rdata.rx_base};
    s3_ctx_q <= s2_ctx_q;
    s3_row_q <= s2_row_q;
    s3_placed_q <= s2_placed_q;
    s4_placed_q <= s3_placed_q;
    s4_ctx_q <= s3_ctx_q;
    s5_placed_q <= s4_placed_q;
    s5_ctx_q <= s4_ctx_q;
  end

  // S2: the access window check and the first bitmap read
  logic s2_access;
  logic [WinSlots-1:0][BlkW-1:0] s2_map;

  assign s2_access = !s2_offset_q[64] && s2_offset_q[63:32] == '0 &&
      33'(s2_offset_q[31:0]) + 33'(s2_q.pkt.len) <= 33'(s2_ctx_q.rx_len) &&
      s2_q.pkt.rkey == s2_ctx_q.rx_rkey;

  // An operation two or four cycles behind one on the same QP read its row
  // before that row was written, so S3 takes the newest of these final rows.
  logic fin1_valid_q;
  logic [QpW-1:0] fin1_qp_q;
  dl_state_t fin1_row_q;
  logic fin2_valid_q;
  logic [QpW-1:0] fin2_qp_q;
  dl_state_t fin2_row_q;
  dl_state_t s4_row_q;

  always_comb begin
    s2_map = s2_row_q.map;
    if (fin1_valid_q && fin1_qp_q == s2_q.qp) begin
      s2_map = fin1_row_q.map;
    end
    if (s4_valid_q && s4_q.op != DlCfgAnswer && s4_q.qp == s2_q.qp) begin
      s2_map = s4_row_q.map;
    end
  end

  logic bits_re;
  logic [BlkW-1:0] bits_raddr;
  logic [BlockPsns-1:0] bits_rdata;
  logic bits_we_q;
  logic [BlkW-1:0] bits_waddr_q;
  logic [BlockPsns-1:0] bits_wdata_q;
  logic rd2_valid;
  logic [BlkW-1:0] rd2_addr;
  logic [BlkW-1:0] s2_rd1_addr;

  assign s2_rd1_addr = s2_map[s2_q.pkt.psn[BlockPsnW+:WinSlotW]];
  assign bits_re = (s2_valid_q && s2_q.op == DlData) || (s3_valid_q && rd2_valid);
  assign bits_raddr = s3_valid_q ? rd2_addr : s2_rd1_addr;

  lug_ram_1r1w #(
      .Depth(NumBlocks),
      .Width(BlockPsns)
  ) u_bits (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (bits_we_q),
      .waddr_i(bits_waddr_q),
      .wdata_i(bits_wdata_q),
      .re_i   (bits_re),
      .raddr_i(bits_raddr),
      .rdata_o(bits_rdata)
  );

  always_ff @(posedge clk_i) begin
    s3_access_q   <= s2_access;
    s3_rd1_addr_q <= s2_rd1_addr;
  end

  // S3: forwarded row and word, classification
  dl_state_t s3_row;
  logic [BlockPsns-1:0] s3_bits;
  logic s5_bits_we_q;
  logic [BlkW-1:0] s5_bits_addr_q;
  logic [BlockPsns-1:0] s5_bits_data_q;

  always_comb begin
    s3_row = s3_row_q;
    if (fin2_valid_q && fin2_qp_q == s3_q.qp) begin
      s3_row = fin2_row_q;
    end
    if (fin1_valid_q && fin1_qp_q == s3_q.qp) begin
      s3_row = fin1_row_q;
    end
    // the word written in the cycle of this read was not seen by it
    s3_bits = (s5_bits_we_q && s5_bits_addr_q == s3_rd1_addr_q) ? s5_bits_data_q : bits_rdata;
  end

  logic c_new;
  logic c_dup;
  logic c_nack;
  nack_reason_e c_reason;
  logic c_no_block;
  logic c_hole;
  logic c_at_cum;
  dl_state_t c_row;
  logic c_bits_we;
  logic [BlkW-1:0] c_bits_addr;
  logic [BlockPsns-1:0] c_bits_wdata;
  logic [BlockPsns-1:0] c_scan;
  logic [RunW-1:0] c_next_rel;
  logic c_next_alloc;
  logic c_next_touched;
  logic c_top;
  logic [MprBlkW-1:0] c_mpr_max;
  logic c_shrink;
  logic c_release_all;
  logic c_write;
  logic [StashW-1:0] c_take;
  logic [RunW-1:0] c_snap_rel;
  logic c_snap_touched;
  logic c_snap_more;

  lug_deliver_class u_class (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_i          (s3_valid_q ? s3_q.op : DlNone),
      .live_i        (s3_q.live),
      .used_i        (s3_q.used),
      .probe_i       (s3_q.probe),
      .pkt_i         (s3_q.pkt),
      .row_i         (s3_row),
      .ctx_i         (s3_ctx_q),
      .bits_i        (s3_bits),
      .access_ok_i   (s3_access_q),
      .tick_i        (tick_q),
      .idle_ticks_i  (glb_i.mpr_idle_ticks),
      .stats_wr_i    (s3_q.wr_stats),
      .stash_i       (stash_i),
      .stash_count_i (stash_count_i),
      .new_o         (c_new),
      .dup_o         (c_dup),
      .nack_o        (c_nack),
      .reason_o      (c_reason),
      .no_block_o    (c_no_block),
      .hole_o        (c_hole),
      .at_cum_o      (c_at_cum),
      .take_o        (c_take),
      .row_o         (c_row),
      .bits_we_o     (c_bits_we),
      .bits_addr_o   (c_bits_addr),
      .bits_wdata_o  (c_bits_wdata),
      .scan_bits_o   (c_scan),
      .rd2_valid_o   (rd2_valid),
      .rd2_addr_o    (rd2_addr),
      .next_rel_o    (c_next_rel),
      .next_alloc_o  (c_next_alloc),
      .next_touched_o(c_next_touched),
      .snap_rel_o    (c_snap_rel),
      .snap_touched_o(c_snap_touched),
      .snap_more_o   (c_snap_more),
      .top_block_o   (c_top),
      .mpr_max_o     (c_mpr_max),
      .shrink_o      (c_shrink),
      .release_all_o (c_release_all),
      .write_o       (c_write)
  );

  assign take_o = c_take;

  // S3 results
  logic s4_new_q;
  logic s4_dup_q;
  logic s4_nack_q;
  nack_reason_e s4_reason_q;
  logic s4_no_block_q;
  logic s4_hole_q;
  logic s4_at_cum_q;
  logic [BlockPsns-1:0] s4_scan_q;
  logic [RunW-1:0] s4_next_rel_q;
  logic s4_next_alloc_q;
  logic s4_next_touched_q;
  logic s4_rd2_q;
  logic s4_top_q;
  logic [MprBlkW-1:0] s4_mpr_max_q;
  logic s4_shrink_q;
  logic s4_release_all_q;
  logic s4_write_q;
  logic s4_snap_touched_q;
  logic [RunW-1:0] s4_snap_rel_q;
  logic s4_snap_more_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_we_q <= 1'b0;
      s5_bits_we_q <= 1'b0;
    end else begin
      bits_we_q <= s3_valid_q && c_bits_we;
      s5_bits_we_q <= bits_we_q;
    end
  end

  always_ff @(posedge clk_i) begin
    bits_waddr_q <= c_bits_addr;
    bits_wdata_q <= c_bits_wdata;
    s5_bits_addr_q <= bits_waddr_q;
    s5_bits_data_q <= bits_wdata_q;
    s4_row_q <= c_row;
    s4_new_q <= c_new;
    s4_dup_q <= c_dup;
    s4_nack_q <= c_nack;
    s4_reason_q <= c_reason;
    s4_no_block_q <= c_no_block;
    s4_hole_q <= c_hole;
    s4_at_cum_q <= c_at_cum;
    s4_scan_q <= c_scan;
    s4_next_rel_q <= c_next_rel;
    s4_next_alloc_q <= c_next_alloc;
    s4_next_touched_q <= c_next_touched;
    s4_rd2_q <= rd2_valid;
    s4_top_q <= c_top;
    s4_mpr_max_q <= c_mpr_max;
    s4_shrink_q <= c_shrink;
    s4_release_all_q <= c_release_all;
    s4_write_q <= c_write;
    s4_snap_touched_q <= c_snap_touched;
    s4_snap_rel_q <= c_snap_rel;
    s4_snap_more_q <= c_snap_more;
  end

  // S4: cumulative ack, MPR and edge
  dl_state_t a_row;
  logic a_moved;
  logic a_grant;
  logic a_release_valid;
  dl_release_t a_release;

  lug_deliver_advance u_advance (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .row_i          (s4_row_q),
      .new_i          (s4_valid_q && s4_new_q),
      .at_cum_i       (s4_at_cum_q),
      .psn_i          (s4_q.pkt.psn),
      .scan_bits_i    (s4_scan_q),
      .next_rel_i     (s4_next_rel_q),
      .next_alloc_i   (s4_next_alloc_q),
      .next_touched_i (s4_next_touched_q),
      .next_bits_i    (bits_rdata),
      .top_block_i    (s4_top_q),
      .mpr_max_i      (s4_mpr_max_q),
      .pool_free_i    (pool_free_i),
      .reserve_i      (glb_i.mpr_reserve_blocks),
      .shrink_i       (s4_valid_q && s4_shrink_q),
      .release_all_i  (s4_valid_q && s4_release_all_q),
      .row_o          (a_row),
      .moved_o        (a_moved),
      .grant_o        (a_grant),
      .release_valid_o(a_release_valid),
      .release_o      (a_release)
  );

  // the word a snapshot reports; in the cumulative ack's block the bits below it are set
  logic [BlockPsns-1:0] snap_bits;
  logic [BlockPsns-1:0] snap_below;

  assign snap_below = (s4_snap_rel_q == '0) ? below_mask(s4_row_q.cum_ack[BlockPsnW-1:0]) : '0;
  assign snap_bits = ((s4_rd2_q && s4_snap_touched_q) ? bits_rdata : '0) | snap_below;

  // WriteIMM record, once the last packet of the message is new
  logic [15:0] ring_offset;

  assign ring_offset = s4_q.pkt.imm_msn & (imm_limit(s4_ctx_q.imm_ring_log2) - 1'b1);
  assign rec_we_o = s4_valid_q && s4_new_q && s4_q.pkt.imm && s4_q.pkt.psn == s4_q.pkt.last_psn;
  assign rec_addr_o = ImmRecW'(s4_ctx_q.imm_ring_base + ring_offset);
  assign rec_data_o = '{
          qp: s4_q.qp,
          msn: s4_q.pkt.imm_msn,
          last_psn: s4_q.pkt.last_psn,
          imm_data: s4_q.pkt.imm_data,
          byte_len: s4_q.pkt.dma_len
      };

  // records of a QP going back to reset are cleared
  assign walk_o = s2_valid_q && s2_q.op == DlReset && s2_q.live;
  assign walk_ring_o = '{base: s2_ctx_q.imm_ring_base, log2: s2_ctx_q.imm_ring_log2};

  // final row and forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin1_valid_q <= 1'b0;
      fin2_valid_q <= 1'b0;
    end else if (s4_valid_q && s4_q.op != DlCfgAnswer) begin
      fin1_valid_q <= 1'b1;
      fin2_valid_q <= fin1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q && s4_q.op != DlCfgAnswer) begin
      fin1_qp_q  <= s4_q.qp;
      fin1_row_q <= a_row;
      fin2_qp_q  <= fin1_qp_q;
      fin2_row_q <= fin1_row_q;
    end
  end

  // S4 results for S5
  dl_result_t s5_res_q;
  logic s5_release_valid_q;
  dl_release_t s5_release_q;

  always_ff @(posedge clk_i) begin
    s5_res_q <= '{
        is_new: s4_new_q,
        dup: s4_dup_q,
        nack: s4_nack_q,
        reason: s4_reason_q,
        no_block: s4_no_block_q,
        hole: s4_hole_q,
        moved: a_moved,
        grant: a_grant,
        shrink: s4_shrink_q,
        release_all: s4_release_all_q,
        write: s4_write_q,
        snap_bits: snap_bits,
        snap_rel: s4_snap_rel_q,
        snap_more: s4_snap_more_q
    };
    s5_release_valid_q <= a_release_valid;
    s5_release_q <= a_release;
  end

  assign fin_row  = fin1_row_q;
  assign state_we = s5_valid_q && s5_res_q.write;
  assign release_valid_o = s5_valid_q && s5_release_valid_q;
  assign release_o = s5_release_q;

  // S5: outputs
  lug_deliver_out u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (s5_valid_q),
      .op_i           (s5_q),
      .res_i          (s5_res_q),
      .row_i          (fin1_row_q),
      .placed_i       (s5_placed_q),
      .ctx_i          (s5_ctx_q),
      .bp_level_i     (bp_level_i),
      .cfg_write_i    (cfg_write),
      .cfg_wdata_i    (cfg_wdata),
      .unit_row_i     (unit_row_i),
      .cfg_rsp_valid_o(cfg_rsp_valid_o),
      .cfg_rsp_o      (cfg_rsp_o),
      .unit_load_o    (unit_load_o),
      .unit_wdata_o   (unit_wdata_o),
      .cmd_valid_o    (cmd_valid_o),
      .cmd_o          (cmd_o),
      .mark_valid_o   (mark_valid_o),
      .mark_o         (mark_o),
      .arr_valid_o    (arr_valid_o),
      .arr_o          (arr_o),
      .snap_valid_o   (snap_valid_o),
      .snap_o         (snap_o),
      .unit_inc_o     (unit_inc_o)
  );


  `LUG_ASSERT(write_on_odd, !state_we || phase)
  `LUG_ASSERT(pass_on_odd, !pass_we_i || phase)
  `LUG_ASSERT(edge_within_reach, !(state_we && (s5_q.live || s5_q.op == DlReady)) || !psn_lt(
              psn_block_start(fin_row.cum_ack) + PsnW'(BlockPsns * WinSlots), fin_row.edge_psn))
  `LUG_ASSERT(no_bits_read_clash, !(s2_valid_q && s2_q.op == DlData && s3_valid_q && rd2_valid))

endmodule
