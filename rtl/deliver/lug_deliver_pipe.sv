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

  // placed-through rows, ahead of the placed engine
  logic [SeqW-1:0] mark_count_q;
  logic [SeqW-1:0] write_seq_q;

  // QpError leaves the row alone, so the placed-through PSN that later SACKs report never moves
  // back
  always_comb begin
    pl_req_o = issue && s0.op inside {DlSnap, DlStatRead, DlReady, DlReset};
    pl_we_o = s0.op inside {DlReady, DlReset};
    pl_qp_o = s0.qp;
    pl_wdata_o = '0;
    pl_wdata_o.failed = s0.op != DlReady;
    pl_wdata_o.mark_floor = mark_count_q;
    pl_wdata_o.write_floor = write_seq_q;
    ring_we_o = issue && s0.op == DlQpcWrite;
    ring_wdata_o = '{base: cfg_ctx.imm_ring_base, log2: cfg_ctx.imm_ring_log2};
  end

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
  // the floors are written here and read by the placed engine only
  /* verilator lint_off UNUSEDSIGNAL */
  dl_placed_t s5_placed_q;
  /* verilator lint_on UNUSEDSIGNAL */
  dl_ctx_t s5_ctx_q;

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

  always_ff @(posedge clk_i) begin
    s1_q <= s0;
    s2_q <= s1_q;
    s3_q <= s2_q;
    s4_q <= s3_q;
    s5_q <= s4_q;
    // S1: capture the rows; the window offset starts here
    s2_row_q <= state_rdata;
    s2_ctx_q <= ctx_rdata;
    s2_placed_q <= pl_rdata_i;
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

  lug_deliver_class u_class (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_i          (s3_valid_q ? s3_q.op : DlNone),
      .live_i        (s3_q.live),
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
    s4_snap_touched_q <= s3_row.run_len != '0 && s3_row.touched[s3_row.cum_ack[BlockPsnW+:WinSlotW]];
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

  // the word a snapshot reports: the cumulative ack's block
  logic [BlockPsns-1:0] snap_bits;

  assign snap_bits = ((s4_rd2_q && s4_snap_touched_q) ? bits_rdata : '0) | below_mask(
      s4_row_q.cum_ack[BlockPsnW-1:0]
  );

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
  logic s5_new_q;
  logic s5_dup_q;
  logic s5_nack_q;
  nack_reason_e s5_reason_q;
  logic s5_no_block_q;
  logic s5_hole_q;
  logic s5_moved_q;
  logic s5_grant_q;
  logic s5_shrink_q;
  logic s5_release_all_q;
  logic s5_write_q;
  logic s5_release_valid_q;
  dl_release_t s5_release_q;
  logic [BlockPsns-1:0] s5_snap_bits_q;

  always_ff @(posedge clk_i) begin
    s5_new_q <= s4_new_q;
    s5_dup_q <= s4_dup_q;
    s5_nack_q <= s4_nack_q;
    s5_reason_q <= s4_reason_q;
    s5_no_block_q <= s4_no_block_q;
    s5_hole_q <= s4_hole_q;
    s5_moved_q <= a_moved;
    s5_grant_q <= a_grant;
    s5_shrink_q <= s4_shrink_q;
    s5_release_all_q <= s4_release_all_q;
    s5_write_q <= s4_write_q;
    s5_release_valid_q <= a_release_valid;
    s5_release_q <= a_release;
    s5_snap_bits_q <= snap_bits;
  end

  assign fin_row  = fin1_row_q;
  assign state_we = s5_valid_q && s5_write_q;

  // S5: outputs
  logic [RxLineCountW-1:0] lines;
  logic write;
  logic [1:0] bursts;
  logic data_drop;

  // a data packet for a QP that is not ready gets no arrival, only its lines back
  assign data_drop = s5_q.op == DlData && !(s5_new_q || s5_dup_q || s5_nack_q);
  assign lines = (!s5_q.pkt.trimmed && !s5_q.pkt.no_buf) ?
      RxLineCountW'((32'(s5_q.pkt.len) + PlaneBytes - 1) / PlaneBytes) : '0;
  assign write = s5_new_q && s5_q.pkt.len != '0;
  assign bursts = !write ? 2'd0 : (13'(s5_q.pkt.va[11:0]) + 13'(s5_q.pkt.len) > 13'd4096) ?
      2'd2 : 2'd1;

  assign cmd_valid_o = s5_valid_q && s5_q.op == DlData && (write || lines != '0);
  assign cmd_o = '{
          write: write,
          plane: s5_q.pkt.plane,
          buf_line: s5_q.pkt.buf_line,
          lines: lines,
          len: s5_q.pkt.len,
          va: s5_q.pkt.va,
          qp: s5_q.qp,
          psn: s5_q.pkt.psn,
          attempt: s5_q.pkt.attempt,
          ev: s5_q.pkt.ev
      };

  assign mark_valid_o = s5_valid_q && s5_moved_q;
  assign mark_o = '{qp: s5_q.qp, cum_ack: fin1_row_q.cum_ack, seq: write_seq_q + SeqW'(bursts)};

  assign release_valid_o = s5_valid_q && s5_release_valid_q;
  assign release_o = s5_release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_seq_q  <= '0;
      mark_count_q <= '0;
    end else if (s5_valid_q) begin
      write_seq_q  <= write_seq_q + SeqW'(bursts);
      mark_count_q <= mark_count_q + SeqW'(mark_valid_o);
    end
  end

  // arrivals: the packet's own, then an MPR change one cycle later
  arrival_t arr_pkt;
  arrival_t arr_mpr;
  logic arr_pkt_valid;
  logic arr_mpr_valid;
  logic mpr_next_q;
  arrival_t mpr_next_data_q;

  always_comb begin
    arr_pkt = '0;
    arr_pkt.qp = s5_q.qp;
    arr_pkt.psn = s5_q.pkt.psn;
    arr_pkt.hole = s5_hole_q;
    arr_pkt.attempt = s5_q.pkt.attempt;
    arr_pkt.len = s5_q.pkt.len;
    arr_pkt.ecn_ce = s5_q.pkt.ecn_ce;
    arr_pkt.ev = s5_q.pkt.ev;
    arr_pkt.plane = s5_q.pkt.plane;
    arr_pkt.tx_ts = s5_q.pkt.tx_ts;
    arr_pkt.arrival_ts = s5_q.pkt.arrival_ts;
    arr_pkt.reason = s5_nack_q ? s5_reason_q : NackNone;
    arr_pkt.kind = s5_new_q ? ArrNew : s5_dup_q ? ArrDup : ArrNack;
    arr_mpr = '0;
    arr_mpr.kind = ArrMprChg;
    arr_mpr.qp = s5_q.qp;
    arr_mpr.psn = fin1_row_q.cum_ack;
  end

  assign arr_pkt_valid = s5_valid_q && (s5_new_q || s5_dup_q || s5_nack_q);
  assign arr_mpr_valid = s5_valid_q && (s5_grant_q || s5_shrink_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mpr_next_q <= 1'b0;
    end else begin
      mpr_next_q <= arr_pkt_valid && arr_mpr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    mpr_next_data_q <= arr_mpr;
  end

  assign arr_valid_o = arr_pkt_valid || arr_mpr_valid || mpr_next_q;
  assign arr_o = mpr_next_q ? mpr_next_data_q : arr_pkt_valid ? arr_pkt : arr_mpr;

  // snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_o <= 1'b0;
    end else begin
      snap_valid_o <= s5_valid_q && s5_q.op == DlSnap;
    end
  end

  snapshot_t snap;

  always_comb begin
    snap = '0;
    snap.qp = s5_q.qp;
    if (s5_q.live) begin
      snap.cum_ack = fin1_row_q.cum_ack;
      snap.placed_psn = s5_placed_q.placed;
      snap.bitmap_base = psn_block_start(fin1_row_q.cum_ack);
      snap.bitmap = s5_snap_bits_q;
      snap.mpr_blocks = 8'(fin1_row_q.mpr);
      snap.imm_limit = imm_limit(s5_ctx_q.imm_ring_log2);
    end
  end

  always_ff @(posedge clk_i) begin
    snap_o <= snap;
  end

  // configuration answers
  qpc_t rsp_qpc;
  logic [CfgRowW-1:0] stat_row;

  always_comb begin
    rsp_qpc = '0;
    rsp_qpc.rx_base = s5_ctx_q.rx_base;
    rsp_qpc.rx_len = s5_ctx_q.rx_len;
    rsp_qpc.rx_rkey = s5_ctx_q.rx_rkey;
    rsp_qpc.imm_ring_base = s5_ctx_q.imm_ring_base;
    rsp_qpc.imm_ring_log2 = s5_ctx_q.imm_ring_log2;
    rsp_qpc.mpr_max_blocks = s5_ctx_q.mpr_max_blocks;
    stat_row = '0;
    stat_row[95:0] = stats_row(fin1_row_q.stats);
    stat_row[119:96] = fin1_row_q.cum_ack;
    stat_row[143:120] = fin1_row_q.edge_psn;
    stat_row[167:144] = fin1_row_q.high;
    stat_row[168+:MprBlkW] = fin1_row_q.mpr;
    stat_row[176+:RunW] = fin1_row_q.run_len;
    stat_row[184] = fin1_row_q.error;
    stat_row[185] = s5_q.live;
    stat_row[215:192] = s5_placed_q.placed;
    stat_row[231:216] = s5_placed_q.next_msn;
    stat_row[232] = s5_placed_q.failed;
  end

  logic cfg_answer;

  assign cfg_answer = s5_valid_q &&
      s5_q.op inside {DlQpcWrite, DlQpcRead, DlStatRead, DlStatWrite, DlCfgAnswer};
  assign unit_load_o = cfg_answer && s5_q.cfg_unit && cfg_write;
  assign unit_wdata_o = cfg_wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rsp_valid_o <= 1'b0;
    end else begin
      cfg_rsp_valid_o <= cfg_answer;
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_rsp_o.err   <= s5_q.cfg_err;
    cfg_rsp_o.rdata <= '0;
    if (!cfg_write) begin
      case (s5_q.op)
        DlQpcRead: cfg_rsp_o.rdata <= CfgRowW'(rsp_qpc);
        DlStatRead: cfg_rsp_o.rdata <= stat_row;
        DlCfgAnswer: cfg_rsp_o.rdata <= s5_q.cfg_unit ? unit_row_i : '0;
        default: ;
      endcase
    end
  end

  // unit counters
  always_comb begin
    unit_inc_o = '0;
    if (s5_valid_q) begin
      unit_inc_o[UstDropQp]   = data_drop;
      unit_inc_o[UstGrants]   = s5_grant_q;
      unit_inc_o[UstShrinks]  = s5_shrink_q;
      unit_inc_o[UstIdleFree] = s5_q.op == DlSweep && s5_release_all_q;
      unit_inc_o[UstNoBlock]  = s5_no_block_q;
    end
  end

  `LUG_ASSERT(write_on_odd, !state_we || phase)
  `LUG_ASSERT(no_bits_read_clash, !(s2_valid_q && s2_q.op == DlData && s3_valid_q && rd2_valid))

endmodule
