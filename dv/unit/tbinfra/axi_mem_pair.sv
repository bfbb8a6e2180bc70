module axi_mem_pair
  import lug_tb_pkg::*;
  import lug_tb_axi_pkg::*;
  import axi_test_pkg::*;
#(
    parameter int DataW = 256,
    parameter int IdW = 4,
    parameter bit Interleave = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   rounds,
    input  int   bursts_per_round,
    output bit   done
);

  localparam int StrbW = DataW / 8;
  localparam int MaxSize = $clog2(StrbW);

  logic [IdW-1:0] awid, bid, arid, rid;
  logic [63:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [DataW-1:0] wdata, rdata;
  logic [StrbW-1:0] wstrb;

  axi_test_master #(
      .DataW(DataW),
      .IdW  (IdW),
      .Seed (64'd100 + DataW)
  ) u_master (
      .clk_i(clk),
      .rst_ni(rst_n),
      .m_axi_awid_o(awid),
      .m_axi_awaddr_o(awaddr),
      .m_axi_awlen_o(awlen),
      .m_axi_awsize_o(awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o(wdata),
      .m_axi_wstrb_o(wstrb),
      .m_axi_wlast_o(wlast),
      .m_axi_wvalid_o(wvalid),
      .m_axi_wready_i(wready),
      .m_axi_bid_i(bid),
      .m_axi_bresp_i(bresp),
      .m_axi_bvalid_i(bvalid),
      .m_axi_bready_o(bready),
      .m_axi_arid_o(arid),
      .m_axi_araddr_o(araddr),
      .m_axi_arlen_o(arlen),
      .m_axi_arsize_o(arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i(rid),
      .m_axi_rdata_i(rdata),
      .m_axi_rresp_i(rresp),
      .m_axi_rlast_i(rlast),
      .m_axi_rvalid_i(rvalid),
      .m_axi_rready_o(rready)
  );

  lug_tb_axi_mem #(
      .DataW(DataW),
      .IdW  (IdW),
      .Name ($sformatf("mem %0d", DataW)),
      .Seed (64'd200 + DataW)
  ) u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_axi_awid_i(awid),
      .s_axi_awaddr_i(awaddr),
      .s_axi_awlen_i(awlen),
      .s_axi_awsize_i(awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awcache_i(4'b0011),
      .s_axi_awprot_i(3'b000),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i(wdata),
      .s_axi_wstrb_i(wstrb),
      .s_axi_wlast_i(wlast),
      .s_axi_wvalid_i(wvalid),
      .s_axi_wready_o(wready),
      .s_axi_bid_o(bid),
      .s_axi_bresp_o(bresp),
      .s_axi_bvalid_o(bvalid),
      .s_axi_bready_i(bready),
      .s_axi_arid_i(arid),
      .s_axi_araddr_i(araddr),
      .s_axi_arlen_i(arlen),
      .s_axi_arsize_i(arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_arcache_i(4'b0011),
      .s_axi_arprot_i(3'b000),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o(rid),
      .s_axi_rdata_o(rdata),
      .s_axi_rresp_o(rresp),
      .s_axi_rlast_o(rlast),
      .s_axi_rvalid_o(rvalid),
      .s_axi_rready_i(rready)
  );

  function automatic axi_test_burst random_burst();
    axi_test_burst item = new();
    item.id_count = 1 << IdW;
    item.max_size = MaxSize;
    if (!item.randomize()) fail("burst randomize failed");
    item.strobe_ppm = u_master.rng.below(2) ? 1_000_000 : 800_000;
    return item;
  endfunction

  function automatic axi_test_burst fixed_burst(longint unsigned address, int len, int size);
    axi_test_burst item = new();
    item.address = address;
    item.len = len;
    item.size = size;
    item.id = 1;
    return item;
  endfunction

  task automatic expect_violations(string what, int count_before, int added);
    if (u_mem.log.count != count_before + added)
      fail($sformatf(
           "mem %0d %s: %0d violations, expected %0d (last: %s)",
           DataW,
           what,
           u_mem.log.count - count_before,
           added,
           u_mem.log.last_message
           ));
    else $display("mem %0d %s: caught", DataW, what);
  endtask

  // raw drive of the write channels, for rules the engine never breaks
  task automatic raw_write(longint unsigned address, int len, int size, bit [1:0] burst,
                           logic [StrbW-1:0] strobe, int wlast_beat);
    @(posedge clk);
    u_master.m_axi_awid_o <= '0;
    u_master.m_axi_awaddr_o <= address;
    u_master.m_axi_awlen_o <= 8'(len);
    u_master.m_axi_awsize_o <= 3'(size);
    u_master.m_axi_awburst_o <= burst;
    u_master.m_axi_awvalid_o <= 1'b1;
    do @(posedge clk); while (!awready);
    u_master.m_axi_awvalid_o <= 1'b0;
    for (int beat = 0; beat <= len; beat++) begin
      u_master.m_axi_wdata_o  <= '0;
      u_master.m_axi_wstrb_o  <= strobe;
      u_master.m_axi_wlast_o  <= beat == wlast_beat || beat == len;
      u_master.m_axi_wvalid_o <= 1'b1;
      do @(posedge clk); while (!wready);
    end
    u_master.m_axi_wvalid_o <= 1'b0;
    u_master.m_axi_bready_o <= 1'b1;
    do @(posedge clk); while (!bvalid);
    u_master.m_axi_bready_o <= 1'b0;
    @(posedge clk);
  endtask

  task automatic negative_checks();
    int count_before;
    int aw_ppm = u_mem.cfg.aw_ready_ppm;
    axi_test_burst item;
    u_mem.log.fatal = 0;

    // a burst across a 4 KB boundary, sent by the engine unclipped
    count_before = u_mem.log.count;
    item = fixed_burst(64'h0000_0040_0000_1ff0, 1, 4);
    u_master.post_write(item);
    u_master.wait_idle();
    expect_violations("4 KB crossing", count_before, 1);

    u_master.wait_idle();
    u_master.engine_on = 0;
    @(posedge clk);
    u_master.m_axi_bready_o <= 1'b0;
    u_master.m_axi_rready_o <= 1'b0;

    count_before = u_mem.log.count;
    raw_write(64'h0000_0040_0000_2000, 1, MaxSize, BurstIncr, '1, 0);
    expect_violations("early wlast", count_before, 1);

    count_before = u_mem.log.count;
    raw_write(64'h0000_0040_0000_2005, 0, 0, BurstIncr, StrbW'(3) << 5, 0);
    expect_violations("strobe outside a narrow transfer", count_before, 1);

    count_before = u_mem.log.count;
    raw_write(64'h0000_0040_0000_2100, 0, MaxSize, BurstFixed, '1, 0);
    expect_violations("FIXED burst", count_before, 1);

    // awvalid stalled, its address changed, then dropped
    count_before = u_mem.log.count;
    u_mem.cfg.aw_ready_ppm = 0;
    repeat (2) @(posedge clk);
    u_master.m_axi_awaddr_o  <= 64'h0000_0040_0000_3000;
    u_master.m_axi_awvalid_o <= 1'b1;
    @(posedge clk);
    u_master.m_axi_awaddr_o <= 64'h0000_0040_0000_3040;
    @(posedge clk);
    u_master.m_axi_awvalid_o <= 1'b0;
    repeat (2) @(posedge clk);
    expect_violations("aw changed and dropped while stalled", count_before, 2);
    u_mem.cfg.aw_ready_ppm = aw_ppm;

    u_master.engine_on = 1;
    u_mem.log.fatal = 1;
  endtask

  task automatic random_rounds();
    for (int round = 0; round < rounds; round++) begin
      for (int index = 0; index < bursts_per_round; index++) u_master.post_write(random_burst());
      u_master.wait_idle();
      for (int index = 0; index < bursts_per_round; index++) u_master.post_read(random_burst());
      u_master.wait_idle();
    end
  endtask

  task automatic backdoor_checks();
    byte unsigned values[];
    byte unsigned readback[];
    axi_test_burst item;
    longint unsigned address = 64'h0000_0040_0001_4000;

    // backdoor in, bus out
    values = new[300];
    foreach (values[index]) begin
      values[index] = 8'(u_master.rng.next());
      u_master.expected[address+index] = values[index];
    end
    u_mem.backdoor_write(address, values);
    u_master.post_read(fixed_burst(address, (300 + StrbW - 1) / StrbW - 1, MaxSize));
    u_master.wait_idle();

    // bus in, backdoor out
    item = fixed_burst(address + 4096 + 3, 9, 0);
    u_master.post_write(item);
    u_master.wait_idle();
    u_mem.backdoor_read(address + 4096, 16, readback);
    for (int index = 0; index < 16; index++)
      if (readback[index] != u_master.expected_byte(address + 4096 + index))
        fail($sformatf("mem %0d backdoor byte %0d is %h", DataW, index, readback[index]));
  endtask

  task automatic error_checks();
    longint unsigned base = 64'h0000_0040_0002_0000;
    axi_test_burst item;
    longint injected = u_mem.errors_injected;
    u_mem.add_error(1'b1, base, base + 4095, 2);
    u_mem.add_error(1'b0, base + 4096, base + 8191, 1, RespSlverr);
    for (int index = 0; index < 3; index++) begin
      item = fixed_burst(base + 64 * index, 0, MaxSize > 6 ? 6 : MaxSize);
      if (index == 1) item.expect_resp = RespSlverr;
      u_master.post_write(item);
    end
    u_master.wait_idle();
    item = fixed_burst(base + 4096, 3, MaxSize);
    item.expect_resp = RespSlverr;
    u_master.post_read(item);
    u_master.post_read(fixed_burst(base, 3, MaxSize));
    u_master.wait_idle();
    if (u_mem.errors_injected - injected != 2)
      fail($sformatf(
           "mem %0d injected %0d errors, expected 2", DataW, u_mem.errors_injected - injected));
  endtask

  task automatic latency_check();
    longint start;
    u_mem.cfg.read_latency = 510;
    u_mem.cfg.read_jitter  = 0;
    u_mem.cfg.backpressure(1_000_000);
    u_master.valid_ppm = 1_000_000;
    u_master.ready_ppm = 1_000_000;
    @(posedge clk);
    start = u_mem.cycle;
    u_master.post_read(fixed_burst(64'h0000_0040_0000_0000, 0, MaxSize));
    u_master.wait_idle();
    $display("mem %0d read of one beat took %0d cycles", DataW, u_mem.cycle - start);
    if (u_mem.cycle - start < 510 || u_mem.cycle - start > 516)
      fail($sformatf("mem %0d read took %0d cycles, latency is 510", DataW, u_mem.cycle - start));
  endtask

  initial begin
    u_mem.rng.set_seed({$urandom, $urandom});
    u_master.rng.set_seed({$urandom, $urandom});
    u_mem.cfg.read_latency = 30;
    u_mem.cfg.read_jitter = 60;
    u_mem.cfg.write_latency = 5;
    u_mem.cfg.write_jitter = 20;
    u_mem.cfg.interleave = Interleave;
    u_mem.cfg.backpressure(700_000);
    wait (rst_n);
    repeat (2) @(posedge clk);

    random_rounds();
    backdoor_checks();
    error_checks();
    negative_checks();
    random_rounds();
    latency_check();

    u_mem.check_idle();
    $display("%s", u_mem.report());
    $display("mem %0d master checked %0d read beats, %0d writes, %0d reads", DataW,
             u_master.beats_checked, u_master.writes_done, u_master.reads_done);
    if (u_mem.reads_out_of_order == 0)
      fail($sformatf("mem %0d returned no read out of order", DataW));
    if (u_mem.writes_out_of_order == 0)
      fail($sformatf("mem %0d answered no write out of order", DataW));
    if (u_mem.max_reads_outstanding < 16)
      fail($sformatf("mem %0d held at most %0d reads", DataW, u_mem.max_reads_outstanding));
    if (u_master.reads_done < rounds * bursts_per_round)
      fail($sformatf("mem %0d: only %0d reads done", DataW, u_master.reads_done));
    done = 1;
  end

  initial done = 0;

endmodule
