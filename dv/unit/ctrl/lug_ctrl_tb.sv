module lug_ctrl_tb;
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tb_pkg::*;

  // register map as documented
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrScratch = 16'h0008;
  localparam logic [15:0] AddrNow = 16'h000C;
  localparam logic [15:0] AddrPlaneStatus = 16'h0010;
  localparam logic [15:0] AddrConst = 16'h0020;
  localparam logic [15:0] AddrGlb = 16'h0100;
  localparam logic [15:0] AddrPlaneAddr = 16'h0200;
  localparam logic [15:0] AddrTblData = 16'h0400;
  localparam logic [15:0] AddrTblIndex = 16'h0440;
  localparam logic [15:0] AddrTblCmd = 16'h0444;
  localparam logic [15:0] AddrTblStatus = 16'h0448;
  localparam logic [15:0] AddrQpCmd = 16'h0500;
  localparam logic [15:0] AddrQpStateIndex = 16'h0504;
  localparam logic [15:0] AddrQpState = 16'h0508;
  localparam logic [15:0] AddrEvtData = 16'h0600;
  localparam logic [15:0] AddrEvtCount = 16'h0604;
  localparam logic [15:0] AddrEvtStatus = 16'h0608;
  localparam logic [15:0] AddrEvtIrqEnable = 16'h060C;
  localparam logic [15:0] AddrSqDb = 16'h0700;
  localparam logic [15:0] AddrCqDb = 16'h0704;
  localparam int unsigned NumGlb = 10;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam logic [1:0] Decerr = 2'b11;

  localparam int unsigned SlowUnit = 7;
  localparam int unsigned TblRowIndexes = 4096;
  localparam longint Watchdog = 400000;
  localparam int unsigned StepTimeout = 5000;

  typedef enum int {
    KindUnmapped,
    KindRo,
    KindRw,
    KindWo,
    KindPop,
    KindW1c
  } kind_e;

  typedef struct {
    evt_t        e;
    bit          has_alt;
    logic [11:0] alt_info;
  } own_exp_t;

  typedef struct {
    logic         write;
    logic [7:0]   table_id;
    logic [19:0]  index;
    logic [511:0] wdata;
    longint       due;
  } pend_t;

  // clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  longint since_reset = 0;
  bit abort = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    since_reset <= rst_n ? since_reset + 1 : 0;
  end

  lug_tb_watchdog #(.DefaultCycles(Watchdog)) u_watchdog (.clk_i(clk));

  // dut ports
  logic [15:0] awaddr;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic [NumPlanes-1:0] plane_up;
  logic irq;
  logic [TsW-1:0] now;
  glb_cfg_t glb;
  plane_addr_t [NumPlanes-1:0] local_addr;
  logic [NumUnits-1:0] cfg_req_valid;
  logic [NumUnits-1:0] cfg_req_ready;
  cfg_req_t cfg_req;
  logic [NumUnits-1:0] cfg_rsp_valid;
  cfg_rsp_t [NumUnits-1:0] cfg_rsp;
  logic [NumUnits-1:0] qp_evt_valid_vec;
  logic qp_evt_valid;
  assign qp_evt_valid = |qp_evt_valid_vec;
  logic [NumUnits-1:0] qp_evt_ready;
  qp_state_evt_t qp_evt;
  logic [NumErrSrcs-1:0] err_valid;
  logic [NumErrSrcs-1:0] err_ready;
  err_req_t [NumErrSrcs-1:0] err;
  logic [NumEvtSrcs-1:0] evt_valid;
  logic [NumEvtSrcs-1:0] evt_ready;
  evt_t [NumEvtSrcs-1:0] evt;
  logic sq_db_valid;
  logic sq_db_ready;
  sq_db_t sq_db;
  logic cq_db_valid;
  logic cq_db_ready;
  cq_db_t cq_db;

  lug_ctrl u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awprot_i (awprot),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arprot_i (arprot),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .plane_up_i      (plane_up),
      .irq_o           (irq),
      .now_o           (now),
      .glb_o           (glb),
      .local_addr_o    (local_addr),
      .cfg_req_valid_o (cfg_req_valid),
      .cfg_req_ready_i (cfg_req_ready),
      .cfg_req_o       (cfg_req),
      .cfg_rsp_valid_i (cfg_rsp_valid),
      .cfg_rsp_i       (cfg_rsp),
      .qp_evt_valid_o  (qp_evt_valid_vec),
      .qp_evt_ready_i  (qp_evt_ready),
      .qp_evt_o        (qp_evt),
      .err_valid_i     (err_valid),
      .err_ready_o     (err_ready),
      .err_i           (err),
      .evt_valid_i     (evt_valid),
      .evt_ready_o     (evt_ready),
      .evt_i           (evt),
      .sq_db_valid_o   (sq_db_valid),
      .sq_db_ready_i   (sq_db_ready),
      .sq_db_o         (sq_db),
      .cq_db_valid_o   (cq_db_valid),
      .cq_db_ready_i   (cq_db_ready),
      .cq_db_o         (cq_db)
  );

  function automatic void fail(input string msg);
    lug_tb_pkg::fail($sformatf("%0d: %s", cycle, msg));
  endfunction

  // register model

  logic [31:0] model_value[logic [15:0]];
  logic [31:0] model_mask[logic [15:0]];
  logic [31:0] tbl_cmd_model;
  int write_errors_seen = 0;
  int read_errors_seen = 0;

  function automatic logic [15:0] glb_addr(input int unsigned n);
    return AddrGlb + 16'(4 * n);
  endfunction

  function automatic logic [15:0] plane_word(input int unsigned plane, input int unsigned word);
    return AddrPlaneAddr + 16'(32 * plane + 4 * word);
  endfunction

  function automatic void model_reset();
    model_value.delete();
    model_mask.delete();
    model_value[AddrScratch] = 0;
    model_mask[AddrScratch]  = 32'hFFFF_FFFF;
    model_value[glb_addr(0)] = 32'((1 << NumPlanes) - 1) << 8;
    model_mask[glb_addr(0)]  = (32'((1 << NumPlanes) - 1) << 8) | 32'h3;
    model_value[glb_addr(1)] = {2'd0, 6'd8, 2'd0, 6'd46, 2'd0, 6'd12, 2'd0, 6'd10};
    model_mask[glb_addr(1)]  = 32'h3F3F_3F3F;
    model_value[glb_addr(2)] = 32'h100;
    model_mask[glb_addr(2)]  = 32'hFF_FFFF;
    model_value[glb_addr(3)] = 425;
    model_mask[glb_addr(3)]  = 32'hFFFF;
    model_value[glb_addr(4)] = {16'd64, 8'd0, 8'd16};
    model_mask[glb_addr(4)]  = 32'hFFFF_00FF;
    model_value[glb_addr(5)] = 12_000 / NumPlanes;
    model_mask[glb_addr(5)]  = 32'hFFFF;
    model_value[glb_addr(6)] = {16'd1024, 8'd0, 8'd4};
    model_mask[glb_addr(6)]  = 32'hFFFF_00FF;
    model_value[glb_addr(7)] = {16'd64, 8'd0, 8'd16};
    model_mask[glb_addr(7)]  = 32'hFFFF_00FF;
    model_value[glb_addr(8)] = 16;
    model_mask[glb_addr(8)]  = 32'hFF;
    model_value[glb_addr(9)] = 64;
    model_mask[glb_addr(9)]  = 32'hFF;
    for (int p = 0; p < NumPlanes; p++) begin
      for (int w = 0; w < 6; w++) begin
        model_value[plane_word(p, w)] = 0;
        model_mask[plane_word(p, w)]  = (w == 1) ? 32'hFFFF : 32'hFFFF_FFFF;
      end
    end
    for (int w = 0; w < 16; w++) begin
      model_value[AddrTblData+16'(4*w)] = 0;
      model_mask[AddrTblData+16'(4*w)]  = 32'hFFFF_FFFF;
    end
    model_value[AddrTblIndex] = 0;
    model_mask[AddrTblIndex] = 32'hF_FFFF;
    model_value[AddrQpStateIndex] = 0;
    model_mask[AddrQpStateIndex] = 32'(NumQp - 1);
    model_value[AddrEvtIrqEnable] = 0;
    model_mask[AddrEvtIrqEnable] = 32'h1;
    tbl_cmd_model = 0;
  endfunction

  function automatic kind_e classify(input logic [15:0] byte_addr);
    logic [15:0] addr;
    addr = {byte_addr[15:2], 2'b00};
    if (addr inside {AddrId, AddrVersion, AddrNow, AddrPlaneStatus, AddrTblStatus, AddrQpState,
                     AddrEvtCount}) begin
      return KindRo;
    end
    if (addr >= AddrConst && addr < AddrConst + 32) return KindRo;
    if (addr inside {AddrTblCmd, AddrQpCmd, AddrSqDb, AddrCqDb}) return KindWo;
    if (addr == AddrEvtData) return KindPop;
    if (addr == AddrEvtStatus) return KindW1c;
    if (model_mask.exists(addr)) return KindRw;
    return KindUnmapped;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic void model_write(input logic [15:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb);
    logic [31:0] mask;
    mask = strobe_mask(strb) & model_mask[addr];
    model_value[addr] = (model_value[addr] & ~mask) | (data & mask);
  endfunction

  function automatic logic [31:0] const_value(input int unsigned n);
    case (n)
      0: return NumPlanes;
      1: return DpW;
      2: return NumQp;
      3: return NumBlocks;
      4: return IftEntries;
      5: return MsgEntries;
      6: return NumCq;
      default: return NumPeers;
    endcase
  endfunction

  // expected settings outputs, packed here from the model's words
  function automatic glb_cfg_t model_glb();
    glb_cfg_t g;
    logic [31:0] w[NumGlb];
    for (int n = 0; n < NumGlb; n++) w[n] = model_value[glb_addr(n)];
    g.tx_enable = w[0][0];
    g.rx_enable = w[0][1];
    g.plane_enable = w[0][8+:NumPlanes];
    g.dscp_data = w[1][5:0];
    g.dscp_rtx = w[1][13:8];
    g.dscp_ctrl = w[1][21:16];
    g.dscp_trim = w[1][29:24];
    g.qpn_base = w[2][23:0];
    g.tick_cycles = w[3][15:0];
    g.sack_pkt_thresh = w[4][7:0];
    g.sack_byte_thresh_kb = w[4][31:16];
    g.sack_timeout = w[5][15:0];
    g.ack_timeout_linear = w[6][7:0];
    g.ack_timeout_cap = w[6][31:16];
    g.mpr_reserve_blocks = w[7][7:0];
    g.mpr_idle_ticks = w[7][31:16];
    g.egress_high_mark = w[8][7:0];
    g.hop_limit = w[9][7:0];
    return g;
  endfunction

  task automatic check_settings_outputs();
    glb_cfg_t g;
    g = model_glb();
    if (glb !== g) fail($sformatf("glb_o %h, expected %h", glb, g));
    for (int p = 0; p < NumPlanes; p++) begin
      logic [ 47:0] mac;
      logic [127:0] gid;
      mac = {model_value[plane_word(p, 1)][15:0], model_value[plane_word(p, 0)]};
      gid = {
        model_value[plane_word(p, 5)],
        model_value[plane_word(p, 4)],
        model_value[plane_word(p, 3)],
        model_value[plane_word(p, 2)]
      };
      if (local_addr[p].mac !== mac || local_addr[p].gid !== gid) begin
        fail($sformatf("local_addr_o[%0d] %h, expected %h %h", p, local_addr[p], mac, gid));
      end
    end
  endtask

  // AXI4-Lite driver

  int unsigned aw_count = 0;
  int unsigned w_count = 0;
  int unsigned b_count = 0;
  int unsigned ar_count = 0;
  int unsigned r_count = 0;

  // outputs are sampled at the falling edge, where they hold the values the
  // next rising edge will see, so the testbench does not depend on how a
  // simulator orders its own processes against the design at the clock edge
  task automatic wait_handshake(input int unsigned channel);
    bit taken;
    do begin
      @(negedge clk);
      case (channel)
        0: taken = awvalid && awready;
        1: taken = wvalid && wready;
        default: taken = arvalid && arready;
      endcase
      @(posedge clk);
    end while (!taken && !abort);
  endtask

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp,
                            input bit no_delay = 1'b0);
    int aw_delay;
    int w_delay;
    int waited;
    aw_delay = no_delay ? 0 : $urandom_range(0, 4);
    w_delay = no_delay ? 0 : $urandom_range(0, 4);
    resp = 2'bxx;
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr | 16'($urandom_range(0, 3));
        awprot  <= 3'($urandom);
        wait_handshake(0);
        awvalid <= 1'b0;
        awaddr  <= 16'($urandom);
      end
      begin
        repeat (w_delay) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        wait_handshake(1);
        wvalid <= 1'b0;
        wdata  <= $urandom;
      end
    join
    waited = 0;
    forever begin
      bit taken;
      logic [1:0] sampled;
      bready <= ($urandom_range(0, 2) != 0);
      @(negedge clk);
      taken   = bvalid && bready;
      sampled = bresp;
      @(posedge clk);
      if (abort) break;
      if (taken) begin
        resp = sampled;
        break;
      end
      if (++waited > StepTimeout) begin
        fail($sformatf("no write response for %h", addr));
        break;
      end
    end
    bready <= 1'b0;
    if (resp inside {Slverr, Decerr}) write_errors_seen++;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp, input bit no_delay = 1'b0);
    int waited;
    resp = 2'bxx;
    data = 'x;
    if (!no_delay) repeat ($urandom_range(0, 4)) @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= addr | 16'($urandom_range(0, 3));
    arprot  <= 3'($urandom);
    wait_handshake(2);
    arvalid <= 1'b0;
    araddr  <= 16'($urandom);
    waited = 0;
    forever begin
      bit taken;
      logic [1:0] sampled;
      logic [31:0] sampled_data;
      rready <= ($urandom_range(0, 2) != 0);
      @(negedge clk);
      taken = rvalid && rready;
      sampled = rresp;
      sampled_data = rdata;
      @(posedge clk);
      if (abort) break;
      if (taken) begin
        resp = sampled;
        data = sampled_data;
        break;
      end
      if (++waited > StepTimeout) begin
        fail($sformatf("no read response for %h", addr));
        break;
      end
    end
    rready <= 1'b0;
    if (resp inside {Slverr, Decerr}) read_errors_seen++;
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] expected, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    if (resp !== expected) begin
      fail($sformatf(
           "write %h = %h strobe %b: response %b, expected %b", addr, data, strb, resp, expected));
    end
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected);
    logic [ 1:0] resp;
    logic [31:0] data;
    axil_read(addr, data, resp);
    if (resp !== Okay || data !== expected) begin
      fail($sformatf("read %h: %h response %b, expected %h", addr, data, resp, expected));
    end
  endtask

  task automatic read_value(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== Okay) fail($sformatf("read %h: response %b", addr, resp));
  endtask

  longint total_b = 0;
  longint total_r = 0;
  longint total_qp_events = 0;

  lug_tb_reset_quiet #(
      .Width(9 + NumUnits + NumErrSrcs + NumEvtSrcs),
      .Name ("reset")
  ) u_reset_quiet (
      .clk_i(clk),
      .rst_ni(rst_n),
      .quiet_i({
        awready,
        wready,
        arready,
        bvalid,
        rvalid,
        cfg_req_valid,
        qp_evt_valid,
        err_ready,
        evt_ready,
        sq_db_valid,
        cq_db_valid,
        irq
      })
  );

  // handshake order and the one-in-flight rule
  always @(posedge clk) begin
    total_b <= total_b + longint'(bvalid && bready);
    total_r <= total_r + longint'(rvalid && rready);
    total_qp_events <= total_qp_events + longint'(qp_evt_valid);
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + 32'(awvalid && awready);
      w_count  <= w_count + 32'(wvalid && wready);
      b_count  <= b_count + 32'(bvalid && bready);
      ar_count <= ar_count + 32'(arvalid && arready);
      r_count  <= r_count + 32'(rvalid && rready);
      if (bvalid && (aw_count <= b_count || w_count <= b_count)) fail("B before its AW and W");
      if (rvalid && ar_count <= r_count) fail("R before its AR");
      if (now != since_reset[31:0]) fail($sformatf("now_o %0d, expected %0d", now, since_reset));
      if (awready && aw_count > b_count) fail("second write address taken before B");
      if (arready && ar_count > r_count) fail("second read address taken before R");
    end
  end

  // unit responders on the configuration bus

  pend_t pend[NumUnits][$];
  logic [511:0] unit_mem[logic [31:0]];
  int unsigned unit_requests[NumUnits];
  longint unit_last_answer[NumUnits];
  cfg_req_t held_req;
  int unsigned slow_min = 30;
  logic [NumUnits-1:0] held_valid;

  function automatic bit unit_knows(input int unsigned unit, input logic [7:0] table_id);
    if (table_id inside {8'h00, 8'h01}) return 1'b1;
    case (unit)
      1: return table_id inside {8'h40, 8'h41};
      4: return table_id == 8'h30;
      5: return table_id inside {8'h10, 8'h11, 8'h12, 8'h13};
      7: return table_id == 8'h20;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] mem_key(input int unsigned unit, input logic [7:0] table_id,
                                          input logic [19:0] index);
    return {4'(unit), table_id, index};
  endfunction

  function automatic logic [511:0] unit_row(input int unsigned unit, input logic [7:0] table_id,
                                            input logic [19:0] index);
    logic [31:0] key;
    key = mem_key(unit, table_id, index);
    return unit_mem.exists(key) ? unit_mem[key] : '0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int u = 0; u < NumUnits; u++) pend[u].delete();
      cfg_req_ready <= '0;
      cfg_rsp_valid <= '0;
      cfg_rsp <= '0;
      held_valid <= '0;
    end else begin
      for (int u = 1; u < NumUnits; u++) begin
        pend_t p;
        logic  error;

        // request checks and acceptance
        if (held_valid[u] && (!cfg_req_valid[u] || cfg_req !== held_req)) begin
          fail($sformatf("unit %0d request dropped or changed before ready", u));
        end
        if (cfg_req_valid[u] && cfg_req_ready[u]) begin
          int unsigned delay;
          delay = (u == SlowUnit) ? $urandom_range(slow_min, 60) : $urandom_range(1, 6);
          p.write = cfg_req.write;
          p.table_id = cfg_req.table_id;
          p.index = cfg_req.index;
          p.wdata = cfg_req.wdata;
          p.due = cycle + longint'(delay);
          pend[u].push_back(p);
          unit_requests[u]++;
        end

        // in-order answers
        cfg_rsp_valid[u] <= 1'b0;
        if (pend[u].size() > 0 && pend[u][0].due <= cycle) begin
          p = pend[u].pop_front();
          // statistics rows of whole units sit high in the index space
          error = !unit_knows(u, p.table_id) ||
              (32'(p.index) >= TblRowIndexes && p.table_id != 8'h01);
          cfg_rsp_valid[u] <= 1'b1;
          cfg_rsp[u].err <= error;
          cfg_rsp[u].rdata <= (p.write || error) ? 512'($urandom) : unit_row(
              u, p.table_id, p.index
          );
          if (p.write && !error) unit_mem[mem_key(u, p.table_id, p.index)] = p.wdata;
          unit_last_answer[u] = cycle;
        end
        cfg_req_ready[u] <= ($urandom_range(0, 3) != 0);
      end
      held_valid <= cfg_req_valid & ~cfg_req_ready;
      held_req   <= cfg_req;
      if (cfg_req_valid[0]) fail("configuration request to unit 0");
    end
  end

  function automatic longint total_requests();
    longint sum = 0;
    foreach (unit_requests[u]) sum += longint'(unit_requests[u]);
    return sum;
  endfunction

  // state event sinks, doorbell sinks

  qp_state_evt_t qp_seen[$];
  int unsigned qp_taken[NumUnits];
  sq_db_t sq_seen[$];
  cq_db_t cq_seen[$];
  longint sq_seen_cycle;
  int unsigned evt_stall_unit = 0;
  int unsigned evt_stall_cycles = 0;
  int unsigned db_ready_percent = 60;
  int unsigned evt_ready_percent = 85;

  // The state event is taken by each unit on its first ready while valid, and
  // valid must stay up, with stable content, until every unit has taken it,
  // then drop at once.
  logic [NumUnits-1:0] evt_acked = '0;
  bit evt_complete = 1'b0;
  qp_state_evt_t evt_held;

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_complete && qp_evt_valid) fail("state event held after every unit took it");
      evt_complete <= 1'b0;
      if (evt_acked != '0 && !qp_evt_valid) fail("state event dropped before every unit took it");
      if (evt_acked != '0 && qp_evt !== evt_held) fail("state event changed while offered");
      if (qp_evt_valid) begin
        if ((qp_evt_valid_vec & evt_acked) != '0)
          fail("state event offered again to a unit that took it");
        if ((qp_evt_valid_vec | evt_acked) != '1)
          fail("state event not offered to a unit that has not taken it");
        for (int u = 0; u < NumUnits; u++) begin
          if (qp_evt_ready[u] && !evt_acked[u]) qp_taken[u]++;
        end
        if ((evt_acked | qp_evt_ready) == '1) begin
          qp_seen.push_back(qp_evt);
          evt_acked <= '0;
          evt_complete <= 1'b1;
        end else begin
          evt_acked <= evt_acked | qp_evt_ready;
        end
        evt_held <= qp_evt;
      end
      if (sq_db_valid && sq_db_ready) begin
        sq_seen.push_back(sq_db);
        sq_seen_cycle = cycle;
      end
      if (cq_db_valid && cq_db_ready) cq_seen.push_back(cq_db);
    end else begin
      evt_acked <= '0;
      evt_complete <= 1'b0;
    end
    qp_evt_ready[0] <= 1'b1;
    for (int u = 1; u < NumUnits; u++) begin
      qp_evt_ready[u] <= (evt_stall_cycles != 0 && u == evt_stall_unit) ?
          1'b0 : ($urandom_range(0, 99) < evt_ready_percent);
    end
    if (evt_stall_cycles != 0) evt_stall_cycles--;
    sq_db_ready <= $urandom_range(0, 99) < db_ready_percent;
    cq_db_ready <= $urandom_range(0, 99) < db_ready_percent;
  end

  // error and event sources

  // each source has its own variables, because non-blocking writes to bits
  // of one packed vector from several processes may clobber each other
  logic err_valid_src[NumErrSrcs];
  err_req_t err_src[NumErrSrcs];
  logic evt_valid_src[NumEvtSrcs];
  evt_t evt_src[NumEvtSrcs];

  always_comb begin
    for (int s = 0; s < NumErrSrcs; s++) begin
      err_valid[s] = err_valid_src[s];
      err[s] = err_src[s];
    end
    for (int s = 0; s < NumEvtSrcs; s++) begin
      evt_valid[s] = evt_valid_src[s];
      evt[s] = evt_src[s];
    end
  end

  err_req_t err_sent[$];
  evt_t evt_sent[NumEvtSrcs][$];
  own_exp_t own_expected[$];
  int unsigned evt_serial = 0;

  task automatic send_err(input int unsigned src, input logic [QpW-1:0] qp, input err_code_e code);
    err_valid_src[src] <= 1'b1;
    err_src[src] <= err_req_t'{qp: qp, code: code};
    begin
      bit taken;
      do begin
        @(negedge clk);
        taken = err_valid[src] && err_ready[src];
        @(posedge clk);
      end while (!taken && !abort);
    end
    if (!abort) err_sent.push_back(err_req_t'{qp: qp, code: code});
    err_valid_src[src] <= 1'b0;
  endtask

  task automatic send_evt(input int unsigned src);
    evt_t e;
    e.code  = evt_code_e'($urandom_range(2, 9));
    e.info  = 12'($urandom);
    e.index = 16'(evt_serial++);
    evt_valid_src[src] <= 1'b1;
    evt_src[src] <= e;
    begin
      bit taken;
      do begin
        @(negedge clk);
        taken = evt_valid[src] && evt_ready[src];
        @(posedge clk);
      end while (!taken && !abort);
    end
    if (!abort) evt_sent[src].push_back(e);
    evt_valid_src[src] <= 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // waits for a number of state events, then a little longer for extras
  task automatic wait_events(input int unsigned count);
    int unsigned waited = 0;
    while (qp_seen.size() < count && waited < StepTimeout) begin
      @(posedge clk);
      waited++;
    end
    idle(50);
  endtask

  // qp model

  qp_state_e qp_model[int unsigned];
  // starting PSNs as {rx, tx}, kept for every QP context written since reset
  logic [47:0] psn_model[int unsigned];
  int unsigned err_dropped_model = 0;

  function automatic void expect_own(input int unsigned qp, input err_code_e code,
                                     input bit has_alt = 1'b0, input err_code_e alt = ErrNone);
    own_exp_t x;
    x.e = evt_t'{code: EvtQpError, info: 12'(code), index: 16'(qp)};
    x.has_alt = has_alt;
    x.alt_info = 12'(alt);
    own_expected.push_back(x);
  endfunction

  function automatic qp_state_e model_state(input int unsigned qp);
    return qp_model.exists(qp) ? qp_model[qp] : QpReset;
  endfunction

  function automatic bit allowed(input qp_state_e from, input qp_state_e to);
    return (from == QpReset && to == QpReady) || (from == QpReady && to == QpError) ||
        (from == QpError && to == QpReset);
  endfunction

  function automatic logic [47:0] model_psn(input int unsigned qp);
    return psn_model.exists(qp) ? psn_model[qp] : '0;
  endfunction

  // only a move to ready carries the starting PSNs
  function automatic qp_state_evt_t expected_event(input int unsigned qp, input qp_state_e state);
    logic [47:0] psn;
    psn = (state == QpReady) ? model_psn(qp) : '0;
    return '{qp: QpW'(qp), state: state, code: ErrNone, tx_psn: psn[23:0], rx_psn: psn[47:24]};
  endfunction

  // a context write on units 0 to 10 or broadcast is refused unless the QP is in reset
  function automatic bit qpc_refused(input int unsigned unit, input logic [7:0] table_id,
                                     input logic [19:0] index);
    return table_id == 8'h00 && 32'(index) < NumQp && (unit <= 10 || unit == 15) &&
        model_state(32'(index)) != QpReset;
  endfunction

  function automatic void model_qpc_write(input int unsigned qp, input logic [511:0] row);
    if (qp < NumQp) psn_model[qp] = {row[14*32+:24], row[13*32+:24]};
  endfunction

  task automatic qp_command(input int unsigned qp, input int unsigned op,
                            input bit expect_known = 1'b1, output logic [1:0] resp);
    int unsigned prior;
    bit legal;
    prior = qp_seen.size();
    legal = qp < NumQp && op < 3 && allowed(model_state(qp), qp_state_e'(op));
    axil_write(AddrQpCmd, {14'd0, 2'(op), 16'(qp)}, 4'hF, resp);
    if (!expect_known) return;
    if (legal) begin
      if (resp !== Okay) fail($sformatf("QP %0d op %0d: response %b, expected OKAY", qp, op, resp));
      if (qp_seen.size() != prior + 1) begin
        fail($sformatf("QP %0d op %0d: %0d state events before B", qp, op, qp_seen.size() - prior));
      end else if (qp_seen[prior] !== expected_event(qp, qp_state_e'(op))) begin
        fail($sformatf("QP %0d op %0d: event %p", qp, op, qp_seen[prior]));
      end
      qp_model[qp] = qp_state_e'(op);
      if (op == 32'(QpError)) expect_own(qp, ErrNone);
    end else begin
      if (resp !== Slverr)
        fail($sformatf("QP %0d op %0d: response %b, expected SLVERR", qp, op, resp));
      if (qp_seen.size() != prior) fail($sformatf("QP %0d op %0d: refused but event sent", qp, op));
    end
  endtask

  task automatic check_qp_state(input int unsigned qp);
    write_expect(AddrQpStateIndex, qp, Okay);
    model_write(AddrQpStateIndex, qp, 4'hF);
    read_expect(AddrQpState, 32'(model_state(qp)));
  endtask

  // event queue checks

  // each source keeps its order, and with drops allowed the events a source
  // sent before the matched one count as dropped
  function automatic bit match_event(input evt_t e, input bit drops_allowed,
                                     inout int unsigned dropped);
    for (int k = 0; k < own_expected.size(); k++) begin
      own_exp_t x;
      x = own_expected[k];
      if (e == x.e || (x.has_alt && e == evt_t
'{code: x.e.code, info: x.alt_info, index: x.e.index}
          )) begin
        if (k != 0 && !drops_allowed) return 1'b0;
        dropped += k;
        for (int d = 0; d <= k; d++) void'(own_expected.pop_front());
        return 1'b1;
      end
    end
    for (int s = 0; s < NumEvtSrcs; s++) begin
      for (int k = 0; k < evt_sent[s].size(); k++) begin
        if (e == evt_sent[s][k]) begin
          if (k != 0 && !drops_allowed) return 1'b0;
          dropped += k;
          for (int d = 0; d <= k; d++) void'(evt_sent[s].pop_front());
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic pop_event(input bit drops_allowed, inout int unsigned dropped, output bit empty);
    logic [31:0] data;
    read_value(AddrEvtData, data);
    empty = data[31:28] == 4'd0;
    if (empty) begin
      if (data != 0) fail($sformatf("empty event read %h", data));
    end else if (!match_event(evt_t'(data), drops_allowed, dropped)) begin
      fail($sformatf("event %h not expected at this point", data));
    end
  endtask

  // pops until empty, then every source must be used up
  task automatic drain_and_check(input bit drops_allowed, output int unsigned dropped,
                                 output int unsigned popped);
    bit empty;
    dropped = 0;
    popped  = 0;
    for (int n = 0; n < 80; n++) begin
      pop_event(drops_allowed, dropped, empty);
      if (empty) break;
      popped++;
    end
    if (drops_allowed) begin
      dropped += own_expected.size() + evt_sent[0].size() + evt_sent[1].size();
    end else if (own_expected.size() + evt_sent[0].size() + evt_sent[1].size() != 0) begin
      fail($sformatf(
           "events never read: own %0d, sources %0d %0d",
           own_expected.size(),
           evt_sent[0].size(),
           evt_sent[1].size()
           ));
    end
    own_expected.delete();
    evt_sent[0].delete();
    evt_sent[1].delete();
    read_expect(AddrEvtCount, 0);
  endtask

  // controller statistics through the table path
  task automatic read_ctrl_stats(output logic [31:0] stats[4]);
    logic [31:0] status;
    write_expect(AddrTblIndex, 0, Okay);
    model_write(AddrTblIndex, 0, 4'hF);
    write_expect(AddrTblCmd, {16'd0, 8'h01, 4'd0, 2'b00, 1'b0, 1'b1}, Okay);
    tbl_cmd_model = {16'd0, 8'h01, 4'd0, 4'd0};
    read_value(AddrTblStatus, status);
    if (status !== 0) fail($sformatf("local statistics read: status %h", status));
    for (int w = 0; w < 4; w++) read_value(AddrTblData + 16'(4 * w), stats[w]);
    for (int w = 0; w < 4; w++) model_value[AddrTblData+16'(4*w)] = stats[w];
    for (int w = 4; w < 16; w++) model_value[AddrTblData+16'(4*w)] = 0;
  endtask

  // table helpers

  task automatic wait_table_idle(output logic [31:0] status);
    int unsigned polls = 0;
    do begin
      read_value(AddrTblStatus, status);
      polls++;
    end while (status[0] && polls < 200);
    if (status[0]) fail("table command never finished");
  endtask

  task automatic stage_row(input logic [511:0] row);
    for (int w = 0; w < 16; w++) begin
      write_expect(AddrTblData + 16'(4 * w), row[32*w+:32], Okay);
      model_value[AddrTblData+16'(4*w)] = row[32*w+:32];
    end
  endtask

  task automatic table_command(input int unsigned unit, input logic [7:0] table_id,
                               input logic [19:0] index, input bit write,
                               output logic [31:0] status);
    logic [31:0] cmd;
    write_expect(AddrTblIndex, 32'(index), Okay);
    model_write(AddrTblIndex, 32'(index), 4'hF);
    cmd = {16'd0, table_id, 4'(unit), 2'b00, write, 1'b1};
    write_expect(AddrTblCmd, cmd, Okay);
    tbl_cmd_model = cmd & 32'hFFFE;
    wait_table_idle(status);
  endtask

  task automatic check_staged(input logic [511:0] row, input string what);
    logic [31:0] data;
    for (int w = 0; w < 16; w++) begin
      read_value(AddrTblData + 16'(4 * w), data);
      if (data !== row[32*w+:32]) begin
        fail($sformatf("%s: staging word %0d %h, expected %h", what, w, data, row[32*w+:32]));
      end
    end
  endtask

  function automatic logic [511:0] random_row();
    logic [511:0] row;
    for (int w = 0; w < 16; w++) row[32*w+:32] = $urandom;
    return row;
  endfunction

  function automatic logic [7:0] known_table(input int unsigned unit);
    logic [7:0] choices[$];
    choices = {8'h00, 8'h01};
    for (int t = 'h10; t <= 'h41; t++) if (unit_knows(unit, 8'(t))) choices.push_back(8'(t));
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  // test steps

  task automatic do_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    abort = 1'b1;
    idle(cycles);
    @(negedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    abort = 1'b0;
    model_reset();
    qp_model.delete();
    psn_model.delete();
    qp_seen.delete();
    own_expected.delete();
    err_sent.delete();
    evt_sent[0].delete();
    evt_sent[1].delete();
    sq_seen.delete();
    cq_seen.delete();
    unit_mem.delete();
    err_dropped_model = 0;
    write_errors_seen = 0;
    read_errors_seen  = 0;
  endtask

  task automatic step_identity();
    logic [31:0] first;
    logic [31:0] second;
    longint prior;
    read_expect(AddrId, 32'h4C55_4752);
    read_expect(AddrVersion, 32'h0001_0000);
    for (int n = 0; n < 8; n++) read_expect(AddrConst + 16'(4 * n), const_value(n));
    prior = since_reset;
    read_value(AddrNow, first);
    if (longint'(first) < prior || longint'(first) > since_reset + 1) begin
      fail($sformatf("NOW %0d outside %0d..%0d", first, prior, since_reset));
    end
    read_value(AddrNow, second);
    if (second <= first) fail("NOW did not advance");
    for (int n = 0; n < 4; n++) begin
      plane_up <= NumPlanes'($urandom);
      idle(2);
      read_expect(AddrPlaneStatus, 32'(plane_up));
    end
    read_expect(AddrTblStatus, 0);
    read_expect(AddrEvtCount, 0);
    read_expect(AddrEvtData, 0);
  endtask

  task automatic step_registers(input int unsigned count);
    logic [15:0] pool[$];
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] resp;
    kind_e kind;
    foreach (model_mask[a]) pool.push_back(a);
    pool.push_back(AddrId);
    pool.push_back(AddrVersion);
    pool.push_back(AddrConst + 16'h4);
    pool.push_back(AddrTblStatus);
    pool.push_back(AddrEvtCount);
    pool.push_back(AddrQpState);
    pool.push_back(AddrTblCmd);
    pool.push_back(AddrQpCmd);
    pool.push_back(AddrSqDb);
    pool.push_back(AddrCqDb);
    pool.push_back(AddrEvtStatus);
    pool.push_back(16'h0014);
    pool.push_back(16'h0128);
    pool.push_back(16'h0218);
    pool.push_back(AddrPlaneAddr + 16'(32 * NumPlanes));
    pool.push_back(16'h0800);
    pool.push_back(16'hFFFC);
    for (int n = 0; n < count; n++) begin
      addr = ($urandom_range(0, 9) == 0) ? 16'($urandom) & 16'h0FFC :
          pool[$urandom_range(0, pool.size()-1)];
      kind = classify(addr);
      if ($urandom_range(0, 1) == 0) begin
        // write
        data = $urandom;
        strb = 4'($urandom);
        if ($urandom_range(0, 2) == 0) strb = 4'hF;
        // command registers only with a partial strobe here
        if (kind == KindWo && strb == 4'hF) strb = 4'h7;
        axil_write(addr, data, strb, resp);
        case (kind)
          KindRw: begin
            if (resp !== Okay) fail($sformatf("write %h: response %b", addr, resp));
            model_write({addr[15:2], 2'b00}, data, strb);
          end
          KindRo, KindPop, KindWo: begin
            if (resp !== Slverr)
              fail($sformatf("write %h: response %b, expected SLVERR", addr, resp));
          end
          KindW1c: begin
            if (resp !== Okay) fail($sformatf("write %h: response %b", addr, resp));
          end
          default: begin
            if (resp !== Decerr)
              fail($sformatf("write %h: response %b, expected DECERR", addr, resp));
          end
        endcase
        idle(1);
        check_settings_outputs();
      end else if ($urandom_range(0, 3) == 0 && kind == KindRw) begin
        // a read and a plain write in flight together
        logic [15:0] other;
        logic [31:0] expected;
        other = (addr == AddrScratch) ? glb_addr(3) : AddrScratch;
        data = $urandom;
        expected = model_value[{addr[15:2], 2'b00}];
        fork
          axil_write(other, data, 4'hF, resp);
          read_expect(addr, expected);
        join
        if (resp !== Okay) fail("concurrent write refused");
        model_write(other, data, 4'hF);
      end else begin
        // read
        logic [31:0] expected;
        logic [31:0] got;
        axil_read(addr, got, resp);
        case (kind)
          KindRw:  expected = model_value[{addr[15:2], 2'b00}];
          KindRo: begin
            case ({
              addr[15:2], 2'b00
            })
              AddrId: expected = 32'h4C55_4752;
              AddrVersion: expected = 32'h0001_0000;
              AddrQpState: expected = 32'(model_state(model_value[AddrQpStateIndex]));
              AddrEvtCount, AddrTblStatus: expected = 0;
              AddrPlaneStatus: expected = 32'(plane_up);
              AddrNow: expected = got;
              default: expected = const_value((32'(addr) - 32'h20) / 4);
            endcase
          end
          KindWo:  expected = ({addr[15:2], 2'b00} == AddrTblCmd) ? tbl_cmd_model : 0;
          default: expected = 0;
        endcase
        if (kind == KindUnmapped) begin
          if (resp !== Decerr || got !== 0)
            fail($sformatf("read %h: %h %b, expected DECERR", addr, got, resp));
        end else if (resp !== Okay || got !== expected) begin
          fail($sformatf("read %h: %h %b, expected %h", addr, got, resp, expected));
        end
      end
    end
    check_settings_outputs();
  endtask

  // fixed patterns and a random word through every plain register
  task automatic step_register_sweep();
    logic [15:0] addrs[$];
    foreach (model_mask[a]) addrs.push_back(a);
    foreach (addrs[k]) begin
      logic [31:0] patterns[5];
      patterns = '{32'hFFFF_FFFF, 32'h0, 32'h5555_5555, 32'hAAAA_AAAA, $urandom};
      foreach (patterns[p]) begin
        write_expect(addrs[k], patterns[p], Okay);
        model_write(addrs[k], patterns[p], 4'hF);
        idle(1);
        check_settings_outputs();
        read_expect(addrs[k], model_value[addrs[k]]);
      end
    end
  endtask

  task automatic step_doorbells(input int unsigned count);
    logic [1:0] resp;
    for (int n = 0; n < count; n++) begin
      bit sq;
      int unsigned index;
      logic [15:0] value;
      int unsigned sq_before;
      int unsigned cq_before;
      sq = 1'($urandom_range(0, 1));
      index = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 65535) :
          $urandom_range(0, (sq ? NumQp : NumCq) - 1);
      value = 16'($urandom);
      db_ready_percent = $urandom_range(5, 90);
      sq_before = sq_seen.size();
      cq_before = cq_seen.size();
      axil_write(sq ? AddrSqDb : AddrCqDb, {16'(index), value}, 4'hF, resp);
      if (index >= (sq ? NumQp : NumCq)) begin
        if (resp !== Slverr) fail("doorbell beyond the build not refused");
        if (sq_seen.size() != sq_before || cq_seen.size() != cq_before)
          fail("refused doorbell forwarded");
      end else begin
        if (resp !== Okay) fail($sformatf("doorbell response %b", resp));
        if (sq) begin
          if (sq_seen.size() != sq_before + 1 || cq_seen.size() != cq_before)
            fail("SQ doorbell not forwarded once before B");
          else if (sq_seen[sq_before] !== sq_db_t'{qp: QpW'(index), producer: value})
            fail("SQ doorbell content");
        end else begin
          if (cq_seen.size() != cq_before + 1 || sq_seen.size() != sq_before)
            fail("CQ doorbell not forwarded once before B");
          else if (cq_seen[cq_before] !== cq_db_t'{cq: CqW'(index), consumer: value})
            fail("CQ doorbell content");
        end
      end
    end
    db_ready_percent = 60;
  endtask

  task automatic step_tables(input int unsigned count);
    logic [31:0] status;
    logic [511:0] row;
    logic [511:0] staged;
    int unsigned requests[NumUnits];
    longint command_cycle;
    for (int n = 0; n < count; n++) begin
      int unsigned unit;
      logic [7:0] table_id;
      logic [19:0] index;
      logic [511:0] old_row;
      bit bad;
      bit refused;
      unit = $urandom_range(1, NumUnits - 1);
      if ($urandom_range(0, 2) == 0) unit = SlowUnit;
      table_id = known_table(unit);
      index = 20'($urandom_range(0, TblRowIndexes - 1));
      bad = n < 2 || $urandom_range(0, 5) == 0;
      if (bad) begin
        if (n == 0 || (n > 1 && $urandom_range(0, 1) == 0)) table_id = 8'h7F;
        else begin
          index = 20'(TblRowIndexes + $urandom_range(0, 1000));
          if (table_id == 8'h01) table_id = 8'h00;
        end
      end

      // write, then read back into cleared staging words
      refused = !bad && qpc_refused(unit, table_id, index);
      old_row = unit_row(unit, table_id, index);
      row = random_row();
      stage_row(row);
      table_command(unit, table_id, index, 1'b1, status);
      if (status[1] !== (bad || refused))
        fail($sformatf(
             "table write unit %0d table %h index %0d: status %h", unit, table_id, index, status));
      staged = random_row();
      stage_row(staged);
      table_command(unit, table_id, index, 1'b0, status);
      if (status[1] !== bad) fail($sformatf("table read unit %0d: status %h", unit, status));
      check_staged(bad ? staged : (refused ? old_row : row), "round trip");
    end

    // writes refused while the slow unit is busy
    make_reset(5);
    make_reset(9);
    row = random_row();
    stage_row(row);
    write_expect(AddrTblIndex, 5, Okay);
    model_write(AddrTblIndex, 5, 4'hF);
    slow_min = 58;
    write_expect(AddrTblCmd, {16'd0, 8'h00, 4'(SlowUnit), 4'b0011}, Okay);
    command_cycle = cycle;
    slow_min = 30;
    tbl_cmd_model = {16'd0, 8'h00, 4'(SlowUnit), 4'b0010};
    read_expect(AddrTblStatus, 1);
    write_expect(AddrTblData + 16'h8, $urandom, Slverr);
    write_expect(AddrTblIndex, 7, Slverr);
    write_expect(AddrTblCmd, {16'd0, 8'h00, 4'd1, 4'b0011}, Slverr);
    read_expect(AddrTblCmd, tbl_cmd_model);

    // a doorbell waits for the busy command
    begin
      logic [1:0] resp;
      int unsigned prior;
      prior = sq_seen.size();
      axil_write(AddrSqDb, {16'd3, 16'd77}, 4'hF, resp);
      if (resp !== Okay || sq_seen.size() != prior + 1) fail("doorbell behind table command");
      else if (unit_last_answer[SlowUnit] <= command_cycle ||
               sq_seen_cycle <= unit_last_answer[SlowUnit]) begin
        fail("doorbell overtook a busy table command");
      end
    end
    wait_table_idle(status);
    if (status !== 0) fail($sformatf("slow write status %h", status));
    if (unit_row(SlowUnit, 8'h00, 5) !== row) fail("slow unit row not written");

    // broadcast QP context write reaches every unit
    for (int u = 0; u < NumUnits; u++) requests[u] = unit_requests[u];
    row = random_row();
    stage_row(row);
    table_command(15, 8'h00, 20'd9, 1'b1, status);
    if (status !== 0) fail($sformatf("broadcast status %h", status));
    model_qpc_write(9, row);
    for (int u = 1; u < NumUnits; u++) begin
      if (unit_requests[u] != requests[u] + 1)
        fail($sformatf("unit %0d saw %0d broadcast requests", u, unit_requests[u] - requests[u]));
      if (unit_row(u, 8'h00, 9) !== row) fail($sformatf("unit %0d missed the broadcast row", u));
    end
    for (int u = 1; u < NumUnits; u++) begin
      stage_row(random_row());
      table_command(u, 8'h00, 20'd9, 1'b0, status);
      if (status !== 0) fail("broadcast readback status");
      check_staged(row, $sformatf("broadcast row from unit %0d", u));
    end

    // statistics rows at the top of the index space reach every unit
    for (int u = 1; u < NumUnits; u++) begin
      logic [19:0] high[4];
      high = '{20'(NumQp), 20'h10000, 20'h80000, 20'hFFFFF};
      foreach (high[k]) begin
        row = random_row();
        stage_row(row);
        table_command(u, 8'h01, high[k], 1'b1, status);
        if (status !== 0) fail($sformatf("unit %0d statistics row %h write status %h", u, high[k],
                                         status));
        stage_row(random_row());
        table_command(u, 8'h01, high[k], 1'b0, status);
        if (status !== 0) fail($sformatf("unit %0d statistics row %h read status %h", u, high[k],
                                         status));
        check_staged(row, $sformatf("unit %0d statistics row %h", u, high[k]));
      end
    end

    // broadcast of a table only some units know
    row = random_row();
    stage_row(row);
    table_command(15, 8'h20, 20'd1, 1'b1, status);
    if (status !== 32'h2) fail($sformatf("partial broadcast status %h", status));
    if (unit_row(7, 8'h20, 1) !== row) fail("partial broadcast missed the unit that knows it");

    // refused commands send nothing
    for (int u = 0; u < NumUnits; u++) requests[u] = unit_requests[u];
    table_command(15, 8'h00, 20'd9, 1'b0, status);
    if (status !== 32'h2) fail("broadcast read not refused");
    for (int u = 11; u < 15; u++) begin
      table_command(u, 8'h00, 20'd9, 1'b1, status);
      if (status !== 32'h2) fail($sformatf("unit %0d not refused", u));
    end
    table_command(0, 8'h00, 20'(NumQp), 1'b0, status);
    if (status !== 32'h2) fail("unit 0 table 0 beyond the QPs not refused");
    table_command(0, 8'h00, 20'(NumQp), 1'b1, status);
    if (status !== 32'h2) fail("unit 0 table 0 write beyond the QPs not refused");
    table_command(0, 8'h01, 20'd1, 1'b0, status);
    if (status !== 32'h2) fail("unit 0 row 1 not refused");
    for (int u = 1; u < NumUnits; u++) begin
      if (unit_requests[u] != requests[u]) fail($sformatf("refused command reached unit %0d", u));
    end
  endtask

  task automatic step_qp(input int unsigned count);
    logic [1:0] resp;
    int unsigned qps[6];
    for (int k = 0; k < 6; k++) qps[k] = $urandom_range(0, NumQp - 1);
    for (int n = 0; n < count; n++) begin
      int unsigned qp;
      int unsigned op;
      qp = qps[$urandom_range(0, 5)];
      op = $urandom_range(0, 9) == 0 ? 3 : $urandom_range(0, 2);
      // beyond the build, with an operation that would be legal for the
      // QP the index would alias to if its upper bits were ignored
      if (n < 2) begin
        int unsigned alias_qp;
        do alias_qp = $urandom_range(0, NumQp - 1); while (model_state(alias_qp) != QpReset);
        qp = (n == 0) ? NumQp + alias_qp : 32'hFFFF;
        if (n == 1) alias_qp = NumQp - 1;
        op = (model_state(alias_qp) == QpReset) ? 1 : 0;
      end
      if ($urandom_range(0, 19) == 0) qp = NumQp + $urandom_range(0, 100);
      evt_ready_percent = $urandom_range(20, 95);
      if ($urandom_range(0, 4) == 0) begin
        evt_stall_unit   = $urandom_range(1, NumUnits - 1);
        evt_stall_cycles = $urandom_range(5, 40);
      end
      qp_command(qp, op, 1'b1, resp);
      if ($urandom_range(0, 2) == 0 && qp < NumQp) check_qp_state(qp);
    end

    // partial write of the command register is refused
    write_expect(AddrQpCmd, {16'h1, 16'd0}, Slverr, 4'h3);
  endtask

  // starting PSNs through broadcast and own QP context writes, read back from
  // unit 0 and carried by the move to ready
  task automatic step_start_psn(input int unsigned count);
    logic [31:0] status;
    logic [511:0] row;
    logic [511:0] expected;
    logic [1:0] resp;
    int unsigned qp;
    int unsigned unwritten;
    int unsigned requests[NumUnits];

    // a QP never written since reset starts at 0 and reads back as 0
    unwritten = NumQp;
    for (int k = 0; k < 20 && unwritten == NumQp; k++) begin
      qp = $urandom_range(0, NumQp - 1);
      if (!psn_model.exists(qp)) unwritten = qp;
    end
    if (unwritten != NumQp) begin
      stage_row(random_row());
      table_command(0, 8'h00, 20'(unwritten), 1'b0, status);
      if (status !== 0) fail($sformatf("unit 0 context read status %h", status));
      check_staged('0, "unwritten starting PSNs");
      if (model_state(unwritten) == QpError) qp_command(unwritten, 32'(QpReset), 1'b1, resp);
      if (model_state(unwritten) == QpReady) begin
        qp_command(unwritten, 32'(QpError), 1'b1, resp);
        qp_command(unwritten, 32'(QpReset), 1'b1, resp);
      end
      qp_command(unwritten, 32'(QpReady), 1'b1, resp);
    end

    for (int n = 0; n < count; n++) begin
      bit own;
      qp = (n == 0) ? NumQp - 1 : $urandom_range(0, NumQp - 1);
      own = $urandom_range(0, 2) == 0;
      row = random_row();
      // the top of the PSN space, so that wrap is reachable
      if (n == 1) begin
        row[13*32+:24] = 24'hFFFFFF;
        row[14*32+:24] = 24'hFFFFC0;
      end
      evt_ready_percent = $urandom_range(30, 95);
      make_reset(qp);
      for (int u = 0; u < NumUnits; u++) requests[u] = unit_requests[u];
      stage_row(row);
      table_command(own ? 0 : 15, 8'h00, 20'(qp), 1'b1, status);
      if (status !== 0) fail($sformatf("context write status %h", status));
      for (int u = 1; u < NumUnits; u++) begin
        if (unit_requests[u] != requests[u] + (own ? 0 : 1))
          fail($sformatf("context write reached unit %0d %0d times", u,
                         unit_requests[u] - requests[u]));
      end
      model_qpc_write(qp, row);

      stage_row(random_row());
      table_command(0, 8'h00, 20'(qp), 1'b0, status);
      if (status !== 0) fail($sformatf("unit 0 context read status %h", status));
      expected = '0;
      expected[13*32+:24] = row[13*32+:24];
      expected[14*32+:24] = row[14*32+:24];
      check_staged(expected, "starting PSNs");

      // the move to ready carries them
      qp_command(qp, 32'(QpReady), 1'b1, resp);
      if (resp !== Okay) fail($sformatf("QP %0d not made ready", qp));
    end

    // an error request racing the context write of another QP
    qp = $urandom_range(0, NumQp - 1);
    make_ready(qp);
    make_reset((qp + 1) % NumQp);
    row = random_row();
    stage_row(row);
    fork
      table_command(15, 8'h00, 20'((qp + 1) % NumQp), 1'b1, status);
      send_err($urandom_range(0, NumErrSrcs - 1), QpW'(qp), ErrRetryExc);
    join
    model_qpc_write((qp + 1) % NumQp, row);
    wait_events(qp_seen.size() + 1);
    qp_model[qp] = QpError;
    expect_own(qp, ErrRetryExc);
  endtask

  // every operation from every state, on one QP
  task automatic step_qp_all_pairs();
    logic [1:0] resp;
    int unsigned qp;
    qp = $urandom_range(0, NumQp - 1);
    for (int from = 0; from < 3; from ++) begin
      for (int op = 0; op < 4; op++) begin
        // walk to the starting state along legal moves
        while (model_state(
            qp
        ) != qp_state_e'(from)) begin
          qp_command(qp, (int'(model_state(qp)) + 1) % 3, 1'b1, resp);
        end
        qp_command(qp, op, 1'b1, resp);
        check_qp_state(qp);
      end
    end
  endtask

  // bring a QP to reset from any state
  task automatic make_reset(input int unsigned qp);
    logic [1:0] resp;
    if (model_state(qp) == QpReady) qp_command(qp, 32'(QpError), 1'b1, resp);
    if (model_state(qp) == QpError) qp_command(qp, 32'(QpReset), 1'b1, resp);
  endtask

  // context writes to a QP outside reset are refused on every unit choice,
  // so the units and the starting PSNs keep what the QP was made ready with
  task automatic step_qpc_guard();
    logic [31:0] status;
    logic [511:0] first;
    logic [511:0] row;
    logic [511:0] expected;
    logic [1:0] resp;
    int unsigned qp;
    int unsigned units[3];
    int unsigned requests[NumUnits];
    qp = $urandom_range(0, NumQp - 1);
    make_reset(qp);
    first = random_row();
    stage_row(first);
    table_command(15, 8'h00, 20'(qp), 1'b1, status);
    if (status !== 0) fail($sformatf("context write in reset: status %h", status));
    model_qpc_write(qp, first);
    qp_command(qp, 32'(QpReady), 1'b1, resp);

    for (int state = 0; state < 2; state++) begin
      units = '{0, $urandom_range(1, NumUnits - 1), 15};
      foreach (units[k]) begin
        for (int u = 0; u < NumUnits; u++) requests[u] = unit_requests[u];
        row = random_row();
        stage_row(row);
        table_command(units[k], 8'h00, 20'(qp), 1'b1, status);
        if (status !== 32'h2)
          fail($sformatf("context write on unit %0d, QP in state %0d: status %h", units[k],
                         model_state(qp), status));
        for (int u = 1; u < NumUnits; u++) begin
          if (unit_requests[u] != requests[u])
            fail($sformatf("refused context write reached unit %0d", u));
          if (unit_row(u, 8'h00, 20'(qp)) !== first)
            fail($sformatf("unit %0d context changed outside reset", u));
        end
      end
      stage_row(random_row());
      table_command(0, 8'h00, 20'(qp), 1'b0, status);
      if (status !== 0) fail($sformatf("unit 0 context read status %h", status));
      expected = '0;
      expected[13*32+:24] = first[13*32+:24];
      expected[14*32+:24] = first[14*32+:24];
      check_staged(expected, "starting PSNs after refused writes");

      // an error request racing a refused write on the same QP
      if (state == 0) begin
        int unsigned prior;
        prior = qp_seen.size();
        row = random_row();
        stage_row(row);
        fork
          table_command(15, 8'h00, 20'(qp), 1'b1, status);
          send_err($urandom_range(0, NumErrSrcs - 1), QpW'(qp), ErrRemAccess);
        join
        if (status !== 32'h2) fail($sformatf("context write racing an error: status %h", status));
        if (unit_row(1, 8'h00, 20'(qp)) !== first) fail("context changed racing an error");
        wait_events(prior + 1);
        if (qp_seen.size() != prior + 1 || qp_seen[prior].state !== QpError)
          fail("error request racing a refused write");
        qp_model[qp] = QpError;
        expect_own(qp, ErrRemAccess);
      end
    end

    // a QP command waits for a busy context write, which the QP in reset takes
    qp_command(qp, 32'(QpReset), 1'b1, resp);
    row = random_row();
    stage_row(row);
    write_expect(AddrTblIndex, qp, Okay);
    model_write(AddrTblIndex, qp, 4'hF);
    slow_min = 58;
    write_expect(AddrTblCmd, {16'd0, 8'h00, 4'd15, 4'b0011}, Okay);
    tbl_cmd_model = {16'd0, 8'h00, 4'd15, 4'b0010};
    slow_min = 30;
    model_qpc_write(qp, row);
    qp_command(qp, 32'(QpReady), 1'b1, resp);
    wait_table_idle(status);
    if (status !== 0) fail($sformatf("context write before a QP command: status %h", status));
    for (int u = 1; u < NumUnits; u++) begin
      if (unit_row(u, 8'h00, 20'(qp)) !== row)
        fail($sformatf("unit %0d missed the context written in reset", u));
    end
  endtask

  // bring a QP to ready from any state
  task automatic make_ready(input int unsigned qp);
    logic [1:0] resp;
    if (model_state(qp) == QpReady) return;
    if (model_state(qp) == QpError) qp_command(qp, 32'(QpReset), 1'b1, resp);
    qp_command(qp, 32'(QpReady), 1'b1, resp);
  endtask

  task automatic step_errors();
    int unsigned qps[NumErrSrcs];
    int unsigned prior;
    int unsigned qp;
    err_code_e codes[NumErrSrcs];
    logic [1:0] resp;

    // four sources in one cycle, distinct QPs
    for (int s = 0; s < NumErrSrcs; s++) begin
      bit again;
      do begin
        qps[s] = $urandom_range(0, NumQp - 1);
        again  = 1'b0;
        for (int t = 0; t < s; t++) again |= qps[t] == qps[s];
      end while (again);
      codes[s] = err_code_e'($urandom_range(1, 10));
      make_ready(qps[s]);
    end
    prior = qp_seen.size();
    fork
      send_err(0, QpW'(qps[0]), codes[0]);
      send_err(1, QpW'(qps[1]), codes[1]);
      send_err(2, QpW'(qps[2]), codes[2]);
      send_err(3, QpW'(qps[3]), codes[3]);
    join
    wait_events(prior + NumErrSrcs);
    if (qp_seen.size() != prior + NumErrSrcs)
      fail($sformatf("%0d error transitions for 4 requests", qp_seen.size() - prior));
    for (int k = prior; k < qp_seen.size(); k++) begin
      int s;
      s = -1;
      for (int t = 0; t < NumErrSrcs; t++) if (qp_seen[k].qp == QpW'(qps[t])) s = t;
      if (s < 0 || qp_seen[k].state != QpError) fail($sformatf("unexpected event %p", qp_seen[k]));
      else begin
        qp_model[qps[s]] = QpError;
        expect_own(qps[s], codes[s]);
      end
    end

    // two requests for one QP in one cycle, one transition and one drop
    qp = qps[0];
    make_ready(qp);
    prior = qp_seen.size();
    fork
      send_err(1, QpW'(qp), ErrRetryExc);
      send_err(3, QpW'(qp), ErrPlacement);
    join
    wait_events(prior + 1);
    if (qp_seen.size() != prior + 1) fail("double error request: not exactly one transition");
    qp_model[qp] = QpError;
    err_dropped_model++;
    // the winner is the arbiter's choice, so either code matches
    expect_own(qp, ErrRetryExc, 1'b1, ErrPlacement);
    begin
      int unsigned dropped;
      int unsigned popped;
      drain_and_check(1'b0, dropped, popped);
    end

    // request for a QP that is not ready is dropped
    qp = qps[1];
    if (model_state(qp) == QpError) qp_command(qp, 32'(QpReset), 1'b1, resp);
    prior = qp_seen.size();
    send_err(2, QpW'(qp), ErrHost);
    idle(50);
    if (qp_seen.size() != prior) fail("error request for a QP in reset changed state");
    err_dropped_model++;
    check_qp_state(qp);

    // hardware and software move one QP to error together
    qp = qps[2];
    make_ready(qp);
    prior = qp_seen.size();
    fork
      send_err(0, QpW'(qp), ErrRemOp);
      axil_write(AddrQpCmd, {14'd0, 2'(QpError), 16'(qp)}, 4'hF, resp);
    join
    wait_events(prior + 1);
    if (qp_seen.size() != prior + 1) fail("racing error requests: not exactly one transition");
    if (resp == Okay) begin
      expect_own(qp, ErrNone);
      err_dropped_model++;
    end else if (resp == Slverr) begin
      expect_own(qp, ErrRemOp);
    end else begin
      fail($sformatf("racing software command response %b", resp));
    end
    qp_model[qp] = QpError;
    check_qp_state(qp);
  endtask

  task automatic step_events();
    int unsigned dropped;
    int unsigned popped;
    logic [31:0] stats[4];
    logic [31:0] prior[4];
    int unsigned total;

    // what earlier steps queued
    drain_and_check(1'b0, dropped, popped);

    // interrupt follows the queue
    write_expect(AddrEvtIrqEnable, 1, Okay);
    model_write(AddrEvtIrqEnable, 1, 4'hF);
    idle(2);
    if (irq) fail("irq with an empty queue");
    send_evt(0);
    idle(6);
    if (!irq) fail("no irq with one event");
    write_expect(AddrEvtIrqEnable, 0, Okay);
    model_write(AddrEvtIrqEnable, 0, 4'hF);
    idle(1);
    if (irq) fail("irq while disabled");
    write_expect(AddrEvtIrqEnable, 1, Okay);
    model_write(AddrEvtIrqEnable, 1, 4'hF);
    drain_and_check(1'b0, dropped, popped);
    idle(1);
    if (irq) fail("irq after the queue emptied");

    // fill past the depth from both sources at once
    read_ctrl_stats(prior);
    total = $urandom_range(70, 100);
    fork
      for (int n = 0; n < total / 2; n++) begin
        if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
        send_evt(0);
      end
      for (int n = total / 2; n < total; n++) begin
        if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
        send_evt(1);
      end
    join
    idle(10);
    read_expect(AddrEvtCount, 64);
    read_expect(AddrEvtStatus, 1);
    if (!irq) fail("no irq with a full queue");
    read_ctrl_stats(stats);
    if (stats[3] - prior[3] != total - 64)
      fail($sformatf("%0d events dropped, expected %0d", stats[3] - prior[3], total - 64));
    drain_and_check(1'b1, dropped, popped);
    if (popped != 64 || dropped != total - 64)
      fail($sformatf("popped %0d dropped %0d of %0d", popped, dropped, total));
    write_expect(AddrEvtStatus, 1, Okay);
    read_expect(AddrEvtStatus, 0);

    // a full queue popped in the cycle an event arrives keeps the event, with
    // the read address and the event taken at the same clock edge
    for (int n = 0; n < 64; n++) send_evt(n % 2);
    idle(10);
    read_expect(AddrEvtCount, 64);
    read_expect(AddrEvtStatus, 0);
    dropped = 0;
    for (int n = 0; n < 6; n++) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      fork
        axil_read(AddrEvtData, data, resp, 1'b1);
        send_evt(0);
      join
      if (resp !== Okay || !match_event(evt_t'(data), 1'b0, dropped))
        fail($sformatf("pop of a full queue: %h", data));
      idle(4);
      read_expect(AddrEvtCount, 64);
    end
    read_expect(AddrEvtStatus, 0);
    drain_and_check(1'b0, dropped, popped);

    // overflow again for the clear checks
    for (int n = 0; n < 66; n++) send_evt(n % 2);
    idle(10);
    read_expect(AddrEvtStatus, 1);
    drain_and_check(1'b1, dropped, popped);
    if (dropped != 2) fail($sformatf("%0d dropped of 66", dropped));
    write_expect(AddrEvtStatus, 0, Okay);
    read_expect(AddrEvtStatus, 1);
    write_expect(AddrEvtStatus, 1, Okay, 4'h2);
    read_expect(AddrEvtStatus, 1);
    write_expect(AddrEvtStatus, 1, Okay);
    read_expect(AddrEvtStatus, 0);

    // steady traffic from both sources while software pops
    dropped = 0;
    fork
      for (int n = 0; n < 30; n++) send_evt(0);
      for (int n = 0; n < 30; n++) send_evt(1);
      for (int n = 0; n < 30; n++) begin
        bit empty;
        pop_event(1'b0, dropped, empty);
      end
    join
    idle(10);
    drain_and_check(1'b0, dropped, popped);
  endtask

  task automatic step_statistics();
    logic [31:0] stats[4];
    int unsigned writes;
    int unsigned reads;
    writes = write_errors_seen;
    reads  = read_errors_seen;
    read_ctrl_stats(stats);
    if (stats[0] != writes)
      fail($sformatf("write error count %0d, expected %0d", stats[0], writes));
    if (stats[1] != reads) fail($sformatf("read error count %0d, expected %0d", stats[1], reads));
    if (stats[2] != err_dropped_model)
      fail($sformatf("dropped error requests %0d, expected %0d", stats[2], err_dropped_model));

    // a local write loads the counters
    stage_row('0);
    write_expect(AddrTblCmd, {16'd0, 8'h01, 4'd0, 4'b0011}, Okay);
    tbl_cmd_model = {16'd0, 8'h01, 4'd0, 4'b0010};
    read_ctrl_stats(stats);
    foreach (stats[c])
      if (stats[c] != 0) fail($sformatf("counter %0d not cleared: %0d", c, stats[c]));
    write_errors_seen = 0;
    read_errors_seen  = 0;
    err_dropped_model = 0;
  endtask

  // random traffic cut by a reset, then an access in the first cycle after it
  task automatic step_reset_mid_traffic();
    int unsigned when;
    logic [31:0] data;
    logic [1:0] wresp;
    logic [1:0] rresp;
    logic [31:0] rdata_first;
    int unsigned qp;
    qp = $urandom_range(0, NumQp - 1);
    make_ready(qp);
    when = $urandom_range(5, 150);
    db_ready_percent = 10;
    fork
      begin
        fork
          for (int n = 0; n < 50 && !abort; n++) begin
            logic [1:0] resp;
            axil_write(($urandom_range(0, 1) == 0) ? AddrScratch : AddrSqDb, $urandom, 4'hF, resp);
          end
          for (int n = 0; n < 50 && !abort; n++) begin
            logic [1:0] resp;
            axil_read(AddrEvtData, data, resp);
          end
          for (int n = 0; n < 30 && !abort; n++) send_err($urandom_range(0, 3), QpW'(qp), ErrHost);
          for (int n = 0; n < 30 && !abort; n++) send_evt($urandom_range(0, 1));
        join
      end
      begin
        idle(when);
        #3;
        rst_n = 1'b0;
        abort = 1'b1;
      end
    join
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    foreach (err_valid_src[k]) err_valid_src[k] <= 1'b0;
    foreach (evt_valid_src[k]) evt_valid_src[k] <= 1'b0;
    idle($urandom_range(2, 6));

    // release just after a clock edge, with both accesses already waiting
    rst_n <= 1'b1;
    abort = 1'b0;
    db_ready_percent = 60;
    model_reset();
    qp_model.delete();
    psn_model.delete();
    qp_seen.delete();
    own_expected.delete();
    err_sent.delete();
    evt_sent[0].delete();
    evt_sent[1].delete();
    sq_seen.delete();
    cq_seen.delete();
    unit_mem.delete();
    err_dropped_model = 0;
    write_errors_seen = 0;
    read_errors_seen = 0;
    data = $urandom;
    fork
      axil_write(AddrScratch, data, 4'hF, wresp, 1'b1);
      axil_read(AddrId, rdata_first, rresp, 1'b1);
    join
    if (wresp !== Okay) fail("first write after reset");
    if (rresp !== Okay || rdata_first !== 32'h4C55_4752) fail("first read after reset");
    model_write(AddrScratch, data, 4'hF);
    read_expect(AddrScratch, data);
    for (int n = 0; n < NumGlb; n++) read_expect(glb_addr(n), model_value[glb_addr(n)]);
    check_settings_outputs();
    check_qp_state(qp);
    read_expect(AddrEvtCount, 0);
    read_expect(AddrEvtStatus, 0);
    read_expect(AddrTblStatus, 0);
  endtask

  // sequence

  initial begin
    int unsigned rounds;
    // a falling reset edge, so that the flops are cleared from any start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    arprot  = '0;
    foreach (err_valid_src[k]) err_valid_src[k] = 1'b0;
    foreach (err_src[k]) err_src[k] = '0;
    foreach (evt_valid_src[k]) evt_valid_src[k] = 1'b0;
    foreach (evt_src[k]) evt_src[k] = '0;
    plane_up = '0;
    foreach (unit_requests[u]) unit_requests[u] = 0;
    foreach (unit_last_answer[u]) unit_last_answer[u] = 0;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;

    do_reset(5);
    if ($test$plusargs("qpc_guard")) begin
      for (int r = 0; r < rounds; r++) begin
        step_qp(20);
        step_qpc_guard();
      end
      finish_test();
    end
    step_identity();
    step_register_sweep();
    step_registers(150);
    for (int r = 0; r < rounds; r++) begin
      step_registers(60);
      step_doorbells(30);
      step_tables(8);
      step_qp(40);
      step_qp_all_pairs();
      step_start_psn(6);
      step_qpc_guard();
      step_errors();
      step_events();
      step_statistics();
      step_reset_mid_traffic();
    end
    step_identity();

    $display("cycles %0d, writes %0d, reads %0d, state events %0d, table requests %0d", cycle,
             total_b, total_r, total_qp_events, total_requests());
    finish_test();
  end

endmodule
