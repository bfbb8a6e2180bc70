package lug_ref_sw_pkg;

  import lug_tb_pkg::*;
  import lug_ref_pkg::*;

  // register map
  localparam bit [15:0] RegId = 16'h0000;
  localparam bit [15:0] RegScratch = 16'h0008;
  localparam bit [15:0] RegNow = 16'h000c;
  localparam bit [15:0] RegPlaneStatus = 16'h0010;
  localparam bit [15:0] RegConstPlanes = 16'h0020;
  localparam bit [15:0] RegConstQps = 16'h0028;
  localparam bit [15:0] RegGlbEnable = 16'h0100;
  localparam bit [15:0] RegGlbDscp = 16'h0104;
  localparam bit [15:0] RegGlbQpnBase = 16'h0108;
  localparam bit [15:0] RegGlbTick = 16'h010c;
  localparam bit [15:0] RegGlbSack = 16'h0110;
  localparam bit [15:0] RegGlbSackTimeout = 16'h0114;
  localparam bit [15:0] RegGlbAckTimeout = 16'h0118;
  localparam bit [15:0] RegGlbMpr = 16'h011c;
  localparam bit [15:0] RegGlbEgress = 16'h0120;
  localparam bit [15:0] RegGlbHopLimit = 16'h0124;
  localparam bit [15:0] RegPlaneBase = 16'h0200;
  localparam bit [15:0] RegTblData = 16'h0400;
  localparam bit [15:0] RegTblIndex = 16'h0440;
  localparam bit [15:0] RegTblCmd = 16'h0444;
  localparam bit [15:0] RegTblStatus = 16'h0448;
  localparam bit [15:0] RegQpCmd = 16'h0500;
  localparam bit [15:0] RegQpStateIndex = 16'h0504;
  localparam bit [15:0] RegQpState = 16'h0508;
  localparam bit [15:0] RegEvtData = 16'h0600;
  localparam bit [15:0] RegEvtCount = 16'h0604;
  localparam bit [15:0] RegEvtStatus = 16'h0608;
  localparam bit [15:0] RegEvtIrqEnable = 16'h060c;
  localparam bit [15:0] RegSqDoorbell = 16'h0700;
  localparam bit [15:0] RegCqDoorbell = 16'h0704;
  localparam bit [31:0] IdValue = 32'h4c55_4752;

  // reset tick and the QP context's timer defaults, in ticks of that tick
  localparam int unsigned TickCyclesReset = 425;
  localparam bit [15:0] QpcAckTimeoutDefault = lug_cfg_pkg::NumPlanes == 2 ? 16'd28 : 16'd16;
  localparam bit [15:0] QpcPktTimeoutDefault = lug_cfg_pkg::NumPlanes == 2 ? 16'd48 : 16'd28;

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;

  // units and tables of the indirect access
  localparam bit [3:0] UnitCtrl = 4'd0;
  localparam bit [3:0] UnitWork = 4'd1;
  localparam bit [3:0] UnitSched = 4'd2;
  localparam bit [3:0] UnitFramer = 4'd4;
  localparam bit [3:0] UnitPath = 4'd5;
  localparam bit [3:0] UnitTracker = 4'd6;
  localparam bit [3:0] UnitCc = 4'd7;
  localparam bit [3:0] UnitFetch = 4'd3;
  localparam bit [3:0] UnitRx = 4'd8;
  localparam bit [3:0] UnitDeliver = 4'd9;
  localparam bit [3:0] UnitFeedback = 4'd10;
  localparam bit [3:0] UnitEvery = 4'd15;
  localparam bit [7:0] TableQpc = 8'h00;
  localparam bit [7:0] TableStats = 8'h01;
  localparam bit [7:0] TablePathProfile = 8'h10;
  localparam bit [7:0] TablePathState = 8'h11;
  localparam bit [7:0] TablePeerGid = 8'h12;
  localparam bit [7:0] TableCcProfile = 8'h20;
  localparam bit [7:0] TablePeerAddr = 8'h30;
  localparam bit [7:0] TableCqContext = 8'h40;

  localparam bit [1:0] QpStateReset = 2'd0;
  localparam bit [1:0] QpStateReady = 2'd1;
  localparam bit [1:0] QpStateError = 2'd2;

  localparam bit [1:0] PathGood = 2'd0;
  localparam bit [1:0] PathSkip = 2'd1;
  localparam bit [1:0] PathDenied = 2'd2;
  localparam bit [1:0] PathAssumedBad = 2'd3;

  localparam int WqeBytes = 64;
  localparam int CqeBytes = 32;

  // the driver's access to one instance's control slave and clock
  virtual class lug_ref_bus;
    pure virtual task write32(bit [15:0] address, bit [31:0] data, bit [1:0] expect_resp);
    pure virtual task read32(bit [15:0] address, output bit [31:0] data,
                             input bit [1:0] expect_resp);
    pure virtual task wait_cycles(int cycles);
    pure virtual function longint now();
  endclass

  // backdoor of a memory model
  virtual class lug_ref_mem;
    pure virtual function void write(longint unsigned address, bytes_t data);
    pure virtual function void read(longint unsigned address, int length, ref bytes_t data);
  endclass

  // QP context as software writes it
  class lug_ref_qpc;
    bit [23:0] dest_qpn;
    bit [1:0] mtu;
    bit pkt_timer = 1'b1;
    bit ack_req_all;
    bit [15:0] peer;
    bit [4:0] path_profile;
    bit [3:0] cc_profile;
    bit [3:0] retry_limit = 4'd7;
    bit [63:0] sq_base;
    bit [3:0] sq_log2 = 4'd6;
    bit [15:0] req_cq;
    bit [15:0] resp_cq;
    bit [15:0] imm_ring_base;
    bit [4:0] mpr_max = 5'd16;
    bit [3:0] imm_ring_log2 = 4'd4;
    bit [15:0] quantum;
    bit [63:0] window_base;
    bit [31:0] window_len;
    bit [31:0] window_rkey;
    // the context defaults of the interface chapter, in ticks of the reset tick
    bit [15:0] pkt_timeout = QpcPktTimeoutDefault;
    bit [15:0] ack_timeout = QpcAckTimeoutDefault;
    bit [7:0] resource_retry_limit = 8'd7;
    bit [15:0] init_window_kb;
    // The starting PSNs are not yet in the interface chapter's QP context.
    // Words 13 and 14 are taken here until they are, and both read as zero
    // to a design that still starts every QP at PSN 0.
    psn_t tx_start_psn;
    psn_t rx_start_psn;

    function int mtu_bytes();
      return mtu == 2'd2 ? 4096 : (mtu == 2'd1 ? 2048 : 1024);
    endfunction

    function bit [511:0] row();
      bit [511:0] value = '0;
      value[0+:24] = dest_qpn;
      value[24+:2] = mtu;
      value[28] = pkt_timer;
      value[29] = ack_req_all;
      value[32+:16] = peer;
      value[48+:5] = path_profile;
      value[56+:4] = cc_profile;
      value[60+:4] = retry_limit;
      value[64+:64] = sq_base;
      value[128+:4] = sq_log2;
      value[144+:16] = req_cq;
      value[160+:16] = resp_cq;
      value[176+:16] = imm_ring_base;
      value[192+:5] = mpr_max;
      value[200+:4] = imm_ring_log2;
      value[208+:16] = quantum;
      value[224+:64] = window_base;
      value[288+:32] = window_len;
      value[320+:32] = window_rkey;
      value[352+:16] = pkt_timeout;
      value[368+:16] = ack_timeout;
      value[384+:8] = resource_retry_limit;
      value[400+:16] = init_window_kb;
      value[416+:24] = tx_start_psn;
      value[448+:24] = rx_start_psn;
      return value;
    endfunction
  endclass

  class lug_ref_sq;
    bit [63:0] base;
    int log2;
    bit [15:0] producer = 0;
  endclass

  class lug_ref_cq;
    bit [63:0] base;
    int log2;
    longint consumer = 0;
    longint rung = 0;
  endclass

  class lug_ref_event;
    bit [ 3:0] code;
    bit [11:0] info;
    bit [15:0] index;
  endclass

  // Software of one instance: programs it through the AXI4-Lite driver and
  // keeps its rings in the descriptor memory by backdoor.
  class lug_ref_sw;
    string name;
    lug_tb_log log;
    lug_ref_bus bus;
    lug_ref_mem desc;
    lug_ref_mem host;
    int planes;
    bit [23:0] qpn_base = 24'h000100;
    bit [5:0] dscp_data = 6'd10;
    bit [5:0] dscp_rtx = 6'd12;
    bit [5:0] dscp_ctrl = 6'd46;
    bit [5:0] dscp_trim = 6'd8;
    int table_timeout = 2000;
    lug_ref_sq sqs[int];
    lug_ref_cq cqs[int];

    // staging words hold the last row written or read until a reset
    bit [511:0] staging;
    bit staging_known = 0;

    function new(string name, lug_ref_bus bus, lug_ref_mem desc, lug_ref_mem host, int planes);
      this.name = name;
      this.bus = bus;
      this.desc = desc;
      this.host = host;
      this.planes = planes;
      log = new(name);
    endfunction

    // what a reset of the instance clears
    function void forget();
      staging_known = 0;
      sqs.delete();
      cqs.delete();
    endfunction

    function bit [23:0] qpn(int qp);
      return qpn_base + 24'(qp);
    endfunction

    task write(bit [15:0] address, bit [31:0] data, bit [1:0] expect_resp = RespOkay);
      bus.write32(address, data, expect_resp);
    endtask

    task read(bit [15:0] address, output bit [31:0] data, input bit [1:0] expect_resp = RespOkay);
      bus.read32(address, data, expect_resp);
    endtask

    task check_id();
      bit [31:0] value;
      read(RegId, value);
      if (value != IdValue) log.error($sformatf("ID reads %h", value));
      read(RegConstPlanes, value);
      if (value != planes)
        log.error($sformatf("CONST_PLANES reads %0d, the build has %0d", value, planes));
    endtask

    // global settings; every plane of the build enabled. With coalescing
    // clear the SACK count, bytes and timeout keep their reset values.
    task setup_globals(bit [15:0] tick_cycles = 16'd425, bit [7:0] sack_packets = 8'd16,
                       bit [15:0] sack_kb = 16'd64, bit [15:0] sack_timeout = 16'd512,
                       bit [7:0] ack_linear = 8'd4, bit [15:0] ack_cap = 16'd1024,
                       bit coalescing = 1'b1);
      write(RegGlbDscp, {2'b0, dscp_trim, 2'b0, dscp_ctrl, 2'b0, dscp_rtx, 2'b0, dscp_data});
      write(RegGlbQpnBase, {8'h0, qpn_base});
      write(RegGlbTick, {16'h0, tick_cycles});
      if (coalescing) begin
        write(RegGlbSack, {sack_kb, 8'h0, sack_packets});
        write(RegGlbSackTimeout, {16'h0, sack_timeout});
      end
      write(RegGlbAckTimeout, {ack_cap, 8'h0, ack_linear});
    endtask

    // a context timer default in ticks of the given tick, rounded up
    function bit [15:0] default_ticks(bit [15:0] reset_ticks, int tick_cycles);
      return 16'((int'(reset_ticks) * int'(TickCyclesReset) + tick_cycles - 1) / tick_cycles);
    endfunction

    task set_mpr(bit [7:0] reserve_blocks, bit [15:0] idle_ticks);
      write(RegGlbMpr, {idle_ticks, 8'h0, reserve_blocks});
    endtask

    task enable(bit tx = 1, bit rx = 1);
      bit [31:0] value = '0;
      value[0] = tx;
      value[1] = rx;
      for (int plane = 0; plane < planes; plane++) value[8+plane] = 1'b1;
      write(RegGlbEnable, value);
    endtask

    task set_plane_addr(int plane, bit [47:0] mac, bit [127:0] gid);
      bit [15:0] slot = RegPlaneBase + 16'(32 * plane);
      write(slot, mac[31:0]);
      write(slot + 16'h4, {16'h0, mac[47:32]});
      for (int word = 0; word < 4; word++) write(slot + 16'h8 + 16'(4 * word), gid[32*word+:32]);
    endtask

    // indirect table access; a command must end without the error bit
    task table_write(bit [3:0] unit, bit [7:0] table_id, int index, bit [511:0] row,
                     bit expect_error = 0);
      for (int word = 0; word < 16; word++)
        if (!staging_known || staging[32*word+:32] != row[32*word+:32])
          write(RegTblData + 16'(4 * word), row[32*word+:32]);
      staging = row;
      staging_known = 1;
      write(RegTblIndex, 32'(index));
      write(RegTblCmd, {16'h0, table_id, unit, 2'b0, 1'b1, 1'b1});
      wait_table(unit, table_id, index, expect_error);
    endtask

    task table_read(bit [3:0] unit, bit [7:0] table_id, int index, output bit [511:0] row);
      bit [31:0] value;
      write(RegTblIndex, 32'(index));
      write(RegTblCmd, {16'h0, table_id, unit, 2'b0, 1'b0, 1'b1});
      wait_table(unit, table_id, index, 0);
      for (int word = 0; word < 16; word++) begin
        read(RegTblData + 16'(4 * word), value);
        row[32*word+:32] = value;
      end
      staging = row;
      staging_known = 1;
    endtask

    local task wait_table(bit [3:0] unit, bit [7:0] table_id, int index, bit expect_error);
      bit [31:0] status;
      longint start = bus.now();
      do begin
        read(RegTblStatus, status);
        if (bus.now() - start > table_timeout) begin
          log.error($sformatf(
                    "table %02h unit %0d index %0d still busy after %0d cycles",
                    table_id,
                    unit,
                    index,
                    table_timeout
                    ));
          return;
        end
      end while (status[0]);
      if (status[1] != expect_error)
        log.error($sformatf(
                  "table %02h unit %0d index %0d: error bit %0d", table_id, unit, index, status[1]
                  ));
    endtask

    // QP context to every unit, then the rings the software keeps for it
    task write_qpc(int qp, lug_ref_qpc qp_context);
      lug_ref_sq sq = new();
      table_write(UnitEvery, TableQpc, qp, qp_context.row());
      sq.base = qp_context.sq_base;
      sq.log2 = qp_context.sq_log2;
      sqs[qp] = sq;
    endtask

    task qp_state(int qp, bit [1:0] state, bit [1:0] expect_resp = RespOkay);
      write(RegQpCmd, {14'h0, state, 16'(qp)}, expect_resp);
    endtask

    task read_qp_state(int qp, output bit [1:0] state);
      bit [31:0] value;
      write(RegQpStateIndex, 32'(qp));
      read(RegQpState, value);
      state = value[1:0];
    endtask

    // CQ context: base in 63:0, log2 size in 67:64, enable in 72; peer
    // address at peer * 4 + plane with MAC in 47:0 and GID in 175:48
    task write_cq(int cq, bit [63:0] base, int log2);
      lug_ref_cq ring = new();
      bit [511:0] row = '0;
      bytes_t zeros = new[CqeBytes << log2];
      foreach (zeros[index]) zeros[index] = 8'h00;
      desc.write(base, zeros);
      row[63:0] = base;
      row[67:64] = 4'(log2);
      row[72] = 1'b1;
      table_write(UnitWork, TableCqContext, cq, row);
      ring.base = base;
      ring.log2 = log2;
      cqs[cq]   = ring;
    endtask

    task write_peer_addr(int peer, int plane, bit [47:0] mac, bit [127:0] gid);
      bit [511:0] row = '0;
      row[47:0]   = mac;
      row[175:48] = gid;
      table_write(UnitFramer, TablePeerAddr, 4 * peer + plane, row);
    endtask

    // The path manager rows follow that unit's own testbench until its
    // chapter is written: a profile entry at profile * 64 + path with valid
    // in 0, the plane in 9:8 and the entropy value in 31:16, a path state at
    // qp * 64 + path in 7:6, and one GID row per peer with valid in 0 and the
    // GID in 159:32. The peer mask is only read, and a GID write resets it to
    // every plane.
    task write_path_entry(int profile, int path, bit [15:0] ev, int plane, bit valid = 1);
      bit [511:0] row = '0;
      row[0] = valid;
      row[9:8] = 2'(plane);
      row[31:16] = ev;
      table_write(UnitPath, TablePathProfile, 64 * profile + path, row);
    endtask

    task write_path_state(int qp, int path, bit [1:0] state);
      bit [511:0] row = '0;
      row[7:6] = state;
      table_write(UnitPath, TablePathState, 64 * qp + path, row);
    endtask

    task write_peer_gid(int peer, bit [127:0] gid);
      bit [511:0] row = '0;
      row[0] = 1'b1;
      row[159:32] = gid;
      table_write(UnitPath, TablePeerGid, peer, row);
    endtask

    task write_cc_profile(int profile, bit [15:0] init_kb = 16'd64, bit [15:0] min_kb = 16'd4,
                          bit [15:0] max_kb = 16'd16384, bit [15:0] ai_step = 16'd1024,
                          bit [7:0] md_factor = 8'd128, bit [15:0] target_delay = 16'd2000,
                          bit [7:0] bp_penalty = 8'd32, bit pace = 0);
      bit [511:0] row = '0;
      row[15:0] = init_kb;
      row[31:16] = min_kb;
      row[47:32] = max_kb;
      row[63:48] = ai_step;
      row[71:64] = md_factor;
      row[87:72] = target_delay;
      row[95:88] = bp_penalty;
      row[96] = pace;
      table_write(UnitCc, TableCcProfile, profile, row);
    endtask

    // send queue: the WQE goes into the ring now, the doorbell separately
    function void post_wqe(int qp, lug_ref_wqe wqe);
      lug_ref_sq sq = sqs[qp];
      longint unsigned slot = longint'(sq.producer) & ((64'd1 << sq.log2) - 1);
      desc.write(sq.base + WqeBytes * slot, wqe.encode());
      sq.producer++;
    endfunction

    task ring_sq(int qp);
      write(RegSqDoorbell, {16'(qp), sqs[qp].producer});
    endtask

    // completion queue by phase bit
    function void poll_cq(int cq, ref lug_ref_cqe found[$]);
      lug_ref_cq ring = cqs[cq];
      forever begin
        bytes_t data;
        longint unsigned slot = longint'(ring.consumer) & ((64'd1 << ring.log2) - 1);
        bit phase = ((ring.consumer >> ring.log2) & 1) == 0;
        lug_ref_cqe cqe;
        desc.read(ring.base + CqeBytes * slot, 1, data);
        if (data[0][0] != phase) break;
        desc.read(ring.base + CqeBytes * slot, CqeBytes, data);
        cqe = new();
        cqe.decode(data);
        found.push_back(cqe);
        ring.consumer++;
      end
    endfunction

    function bit cq_doorbell_due(int cq);
      return cqs[cq].consumer - cqs[cq].rung >= (1 << cqs[cq].log2) / 4;
    endfunction

    task ring_cq(int cq);
      cqs[cq].rung = cqs[cq].consumer;
      write(RegCqDoorbell, {16'(cq), 16'(cqs[cq].consumer)});
    endtask

    task read_event(output lug_ref_event event_entry);
      bit [31:0] value;
      read(RegEvtData, value);
      event_entry = new();
      event_entry.code = value[31:28];
      event_entry.info = value[27:16];
      event_entry.index = value[15:0];
    endtask
  endclass

endpackage
