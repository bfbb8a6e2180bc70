module tb_top
  import lug_tb_pkg::*;
  import lug_cfg_pkg::*;
#(
    parameter longint WatchdogCycles = 2_000_000
);

  localparam int Planes = int'(NumPlanes);

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Each instance has its own reset. The models see rst_a_n and rst_b_n, which
  // are low from time zero. The blocks' rst_ni is held high for the first
  // +power_up_cycles (4 by default) and only then follows them, so its fall
  // makes an asynchronous reset edge even when a block starts from a random
  // state whose synchronizer output is already low. With 0 it falls at time
  // zero, after every process waits on it.
  logic rst_a_n = 1'b0;
  logic rst_b_n = 1'b0;
  logic power_up = 1'b1;
  logic dut_rst_a_n;
  logic dut_rst_b_n;
  assign dut_rst_a_n = rst_a_n | power_up;
  assign dut_rst_b_n = rst_b_n | power_up;

  // The blocks run from their start state while power_up is high, so the
  // models skip their quiet-in-reset checks and the blocks' assertions are
  // off until the reset edge has passed.
  initial begin
    automatic int power_up_cycles = int'(plusarg_int("power_up_cycles", 4));
    if (power_up_cycles == 0) power_up <= 1'b0;
    else begin
      quiet_checks(1'b0);
      $assertoff(0, u_dut_a);
      $assertoff(0, u_dut_b);
      repeat (power_up_cycles) @(posedge clk);
      power_up <= 1'b0;
      repeat (2) @(posedge clk);
      $asserton(0, u_dut_a);
      $asserton(0, u_dut_b);
      quiet_checks(1'b1);
    end
  end

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  lug_tb_watchdog #(.DefaultCycles(WatchdogCycles)) u_watchdog (.clk_i(clk));

  // planes
  logic [NumPlanes-1:0][PlaneW-1:0] a_tx_tdata, b_tx_tdata, a_rx_tdata, b_rx_tdata;
  logic [NumPlanes-1:0][PlaneKeepW-1:0] a_tx_tkeep, b_tx_tkeep, a_rx_tkeep, b_rx_tkeep;
  logic [NumPlanes-1:0] a_tx_tlast, b_tx_tlast, a_rx_tlast, b_rx_tlast;
  logic [NumPlanes-1:0] a_tx_tvalid, b_tx_tvalid, a_rx_tvalid, b_rx_tvalid;
  logic [NumPlanes-1:0] a_tx_tready, b_tx_tready, a_rx_tready, b_rx_tready;
  logic [NumPlanes-1:0] a_rx_tuser, b_rx_tuser, a_plane_up, b_plane_up;
  logic irq_a;
  logic irq_b;

  lug_tb_fabric #(
      .NumPlanes(Planes)
  ) u_fabric (
      .clk_i(clk),
      .rst_a_ni(rst_a_n),
      .rst_b_ni(rst_b_n),
      .a_tx_tdata_i(a_tx_tdata),
      .a_tx_tkeep_i(a_tx_tkeep),
      .a_tx_tlast_i(a_tx_tlast),
      .a_tx_tvalid_i(a_tx_tvalid),
      .a_tx_tready_o(a_tx_tready),
      .a_rx_tdata_o(a_rx_tdata),
      .a_rx_tkeep_o(a_rx_tkeep),
      .a_rx_tlast_o(a_rx_tlast),
      .a_rx_tuser_o(a_rx_tuser),
      .a_rx_tvalid_o(a_rx_tvalid),
      .a_rx_tready_i(a_rx_tready),
      .a_plane_up_o(a_plane_up),
      .b_tx_tdata_i(b_tx_tdata),
      .b_tx_tkeep_i(b_tx_tkeep),
      .b_tx_tlast_i(b_tx_tlast),
      .b_tx_tvalid_i(b_tx_tvalid),
      .b_tx_tready_o(b_tx_tready),
      .b_rx_tdata_o(b_rx_tdata),
      .b_rx_tkeep_o(b_rx_tkeep),
      .b_rx_tlast_o(b_rx_tlast),
      .b_rx_tuser_o(b_rx_tuser),
      .b_rx_tvalid_o(b_rx_tvalid),
      .b_rx_tready_i(b_rx_tready),
      .b_plane_up_o(b_plane_up)
  );

  // instance a
  logic [AxilAddrW-1:0] a_axil_awaddr, a_axil_araddr;
  logic [2:0] a_axil_awprot, a_axil_arprot;
  logic a_axil_awvalid, a_axil_awready, a_axil_wvalid, a_axil_wready;
  logic a_axil_bvalid, a_axil_bready, a_axil_arvalid, a_axil_arready;
  logic a_axil_rvalid, a_axil_rready;
  logic [AxilDataW-1:0] a_axil_wdata, a_axil_rdata;
  logic [3:0] a_axil_wstrb;
  logic [1:0] a_axil_bresp, a_axil_rresp;

  logic [DescIdW-1:0] a_desc_awid, a_desc_bid, a_desc_arid, a_desc_rid;
  logic [AxiAddrW-1:0] a_desc_awaddr, a_desc_araddr;
  logic [7:0] a_desc_awlen, a_desc_arlen;
  logic [2:0] a_desc_awsize, a_desc_arsize, a_desc_awprot, a_desc_arprot;
  logic [1:0] a_desc_awburst, a_desc_arburst, a_desc_bresp, a_desc_rresp;
  logic [3:0] a_desc_awcache, a_desc_arcache;
  logic a_desc_awvalid, a_desc_awready, a_desc_wlast, a_desc_wvalid, a_desc_wready;
  logic a_desc_bvalid, a_desc_bready, a_desc_arvalid, a_desc_arready;
  logic a_desc_rlast, a_desc_rvalid, a_desc_rready;
  logic [DescDataW-1:0] a_desc_wdata, a_desc_rdata;
  logic [DescDataW/8-1:0] a_desc_wstrb;

  logic [HostIdW-1:0] a_host_awid, a_host_bid, a_host_arid, a_host_rid;
  logic [AxiAddrW-1:0] a_host_awaddr, a_host_araddr;
  logic [7:0] a_host_awlen, a_host_arlen;
  logic [2:0] a_host_awsize, a_host_arsize, a_host_awprot, a_host_arprot;
  logic [1:0] a_host_awburst, a_host_arburst, a_host_bresp, a_host_rresp;
  logic [3:0] a_host_awcache, a_host_arcache;
  logic a_host_awvalid, a_host_awready, a_host_wlast, a_host_wvalid, a_host_wready;
  logic a_host_bvalid, a_host_bready, a_host_arvalid, a_host_arready;
  logic a_host_rlast, a_host_rvalid, a_host_rready;
  logic [HostDataW-1:0] a_host_wdata, a_host_rdata;
  logic [HostDataW/8-1:0] a_host_wstrb;

  lug_top u_dut_a (
      .clk_i(clk),
      .rst_ni(dut_rst_a_n),
      .s_axil_awaddr_i(a_axil_awaddr),
      .s_axil_awprot_i(a_axil_awprot),
      .s_axil_awvalid_i(a_axil_awvalid),
      .s_axil_awready_o(a_axil_awready),
      .s_axil_wdata_i(a_axil_wdata),
      .s_axil_wstrb_i(a_axil_wstrb),
      .s_axil_wvalid_i(a_axil_wvalid),
      .s_axil_wready_o(a_axil_wready),
      .s_axil_bresp_o(a_axil_bresp),
      .s_axil_bvalid_o(a_axil_bvalid),
      .s_axil_bready_i(a_axil_bready),
      .s_axil_araddr_i(a_axil_araddr),
      .s_axil_arprot_i(a_axil_arprot),
      .s_axil_arvalid_i(a_axil_arvalid),
      .s_axil_arready_o(a_axil_arready),
      .s_axil_rdata_o(a_axil_rdata),
      .s_axil_rresp_o(a_axil_rresp),
      .s_axil_rvalid_o(a_axil_rvalid),
      .s_axil_rready_i(a_axil_rready),
      .m_axi_desc_awid_o(a_desc_awid),
      .m_axi_desc_awaddr_o(a_desc_awaddr),
      .m_axi_desc_awlen_o(a_desc_awlen),
      .m_axi_desc_awsize_o(a_desc_awsize),
      .m_axi_desc_awburst_o(a_desc_awburst),
      .m_axi_desc_awcache_o(a_desc_awcache),
      .m_axi_desc_awprot_o(a_desc_awprot),
      .m_axi_desc_awvalid_o(a_desc_awvalid),
      .m_axi_desc_awready_i(a_desc_awready),
      .m_axi_desc_wdata_o(a_desc_wdata),
      .m_axi_desc_wstrb_o(a_desc_wstrb),
      .m_axi_desc_wlast_o(a_desc_wlast),
      .m_axi_desc_wvalid_o(a_desc_wvalid),
      .m_axi_desc_wready_i(a_desc_wready),
      .m_axi_desc_bid_i(a_desc_bid),
      .m_axi_desc_bresp_i(a_desc_bresp),
      .m_axi_desc_bvalid_i(a_desc_bvalid),
      .m_axi_desc_bready_o(a_desc_bready),
      .m_axi_desc_arid_o(a_desc_arid),
      .m_axi_desc_araddr_o(a_desc_araddr),
      .m_axi_desc_arlen_o(a_desc_arlen),
      .m_axi_desc_arsize_o(a_desc_arsize),
      .m_axi_desc_arburst_o(a_desc_arburst),
      .m_axi_desc_arcache_o(a_desc_arcache),
      .m_axi_desc_arprot_o(a_desc_arprot),
      .m_axi_desc_arvalid_o(a_desc_arvalid),
      .m_axi_desc_arready_i(a_desc_arready),
      .m_axi_desc_rid_i(a_desc_rid),
      .m_axi_desc_rdata_i(a_desc_rdata),
      .m_axi_desc_rresp_i(a_desc_rresp),
      .m_axi_desc_rlast_i(a_desc_rlast),
      .m_axi_desc_rvalid_i(a_desc_rvalid),
      .m_axi_desc_rready_o(a_desc_rready),
      .m_axi_host_awid_o(a_host_awid),
      .m_axi_host_awaddr_o(a_host_awaddr),
      .m_axi_host_awlen_o(a_host_awlen),
      .m_axi_host_awsize_o(a_host_awsize),
      .m_axi_host_awburst_o(a_host_awburst),
      .m_axi_host_awcache_o(a_host_awcache),
      .m_axi_host_awprot_o(a_host_awprot),
      .m_axi_host_awvalid_o(a_host_awvalid),
      .m_axi_host_awready_i(a_host_awready),
      .m_axi_host_wdata_o(a_host_wdata),
      .m_axi_host_wstrb_o(a_host_wstrb),
      .m_axi_host_wlast_o(a_host_wlast),
      .m_axi_host_wvalid_o(a_host_wvalid),
      .m_axi_host_wready_i(a_host_wready),
      .m_axi_host_bid_i(a_host_bid),
      .m_axi_host_bresp_i(a_host_bresp),
      .m_axi_host_bvalid_i(a_host_bvalid),
      .m_axi_host_bready_o(a_host_bready),
      .m_axi_host_arid_o(a_host_arid),
      .m_axi_host_araddr_o(a_host_araddr),
      .m_axi_host_arlen_o(a_host_arlen),
      .m_axi_host_arsize_o(a_host_arsize),
      .m_axi_host_arburst_o(a_host_arburst),
      .m_axi_host_arcache_o(a_host_arcache),
      .m_axi_host_arprot_o(a_host_arprot),
      .m_axi_host_arvalid_o(a_host_arvalid),
      .m_axi_host_arready_i(a_host_arready),
      .m_axi_host_rid_i(a_host_rid),
      .m_axi_host_rdata_i(a_host_rdata),
      .m_axi_host_rresp_i(a_host_rresp),
      .m_axi_host_rlast_i(a_host_rlast),
      .m_axi_host_rvalid_i(a_host_rvalid),
      .m_axi_host_rready_o(a_host_rready),
      .tx_plane_tdata_o(a_tx_tdata),
      .tx_plane_tkeep_o(a_tx_tkeep),
      .tx_plane_tlast_o(a_tx_tlast),
      .tx_plane_tvalid_o(a_tx_tvalid),
      .tx_plane_tready_i(a_tx_tready),
      .rx_plane_tdata_i(a_rx_tdata),
      .rx_plane_tkeep_i(a_rx_tkeep),
      .rx_plane_tlast_i(a_rx_tlast),
      .rx_plane_tuser_i(a_rx_tuser),
      .rx_plane_tvalid_i(a_rx_tvalid),
      .rx_plane_tready_o(a_rx_tready),
      .plane_up_i(a_plane_up),
      .irq_o(irq_a)
  );

  lug_tb_axil_master #(
      .AddrW(AxilAddrW),
      .Name ("axil a")
  ) u_axil_a (
      .clk_i(clk),
      .rst_ni(rst_a_n),
      .m_axil_awaddr_o(a_axil_awaddr),
      .m_axil_awprot_o(a_axil_awprot),
      .m_axil_awvalid_o(a_axil_awvalid),
      .m_axil_awready_i(a_axil_awready),
      .m_axil_wdata_o(a_axil_wdata),
      .m_axil_wstrb_o(a_axil_wstrb),
      .m_axil_wvalid_o(a_axil_wvalid),
      .m_axil_wready_i(a_axil_wready),
      .m_axil_bresp_i(a_axil_bresp),
      .m_axil_bvalid_i(a_axil_bvalid),
      .m_axil_bready_o(a_axil_bready),
      .m_axil_araddr_o(a_axil_araddr),
      .m_axil_arprot_o(a_axil_arprot),
      .m_axil_arvalid_o(a_axil_arvalid),
      .m_axil_arready_i(a_axil_arready),
      .m_axil_rdata_i(a_axil_rdata),
      .m_axil_rresp_i(a_axil_rresp),
      .m_axil_rvalid_i(a_axil_rvalid),
      .m_axil_rready_o(a_axil_rready)
  );

  lug_tb_axi_mem #(
      .DataW(DescDataW),
      .IdW  (DescIdW),
      .AddrW(AxiAddrW),
      .Name ("desc mem a")
  ) u_desc_mem_a (
      .clk_i(clk),
      .rst_ni(rst_a_n),
      .s_axi_awid_i(a_desc_awid),
      .s_axi_awaddr_i(a_desc_awaddr),
      .s_axi_awlen_i(a_desc_awlen),
      .s_axi_awsize_i(a_desc_awsize),
      .s_axi_awburst_i(a_desc_awburst),
      .s_axi_awcache_i(a_desc_awcache),
      .s_axi_awprot_i(a_desc_awprot),
      .s_axi_awvalid_i(a_desc_awvalid),
      .s_axi_awready_o(a_desc_awready),
      .s_axi_wdata_i(a_desc_wdata),
      .s_axi_wstrb_i(a_desc_wstrb),
      .s_axi_wlast_i(a_desc_wlast),
      .s_axi_wvalid_i(a_desc_wvalid),
      .s_axi_wready_o(a_desc_wready),
      .s_axi_bid_o(a_desc_bid),
      .s_axi_bresp_o(a_desc_bresp),
      .s_axi_bvalid_o(a_desc_bvalid),
      .s_axi_bready_i(a_desc_bready),
      .s_axi_arid_i(a_desc_arid),
      .s_axi_araddr_i(a_desc_araddr),
      .s_axi_arlen_i(a_desc_arlen),
      .s_axi_arsize_i(a_desc_arsize),
      .s_axi_arburst_i(a_desc_arburst),
      .s_axi_arcache_i(a_desc_arcache),
      .s_axi_arprot_i(a_desc_arprot),
      .s_axi_arvalid_i(a_desc_arvalid),
      .s_axi_arready_o(a_desc_arready),
      .s_axi_rid_o(a_desc_rid),
      .s_axi_rdata_o(a_desc_rdata),
      .s_axi_rresp_o(a_desc_rresp),
      .s_axi_rlast_o(a_desc_rlast),
      .s_axi_rvalid_o(a_desc_rvalid),
      .s_axi_rready_i(a_desc_rready)
  );

  lug_tb_axi_mem #(
      .DataW(HostDataW),
      .IdW  (HostIdW),
      .AddrW(AxiAddrW),
      .Name ("host mem a")
  ) u_host_mem_a (
      .clk_i(clk),
      .rst_ni(rst_a_n),
      .s_axi_awid_i(a_host_awid),
      .s_axi_awaddr_i(a_host_awaddr),
      .s_axi_awlen_i(a_host_awlen),
      .s_axi_awsize_i(a_host_awsize),
      .s_axi_awburst_i(a_host_awburst),
      .s_axi_awcache_i(a_host_awcache),
      .s_axi_awprot_i(a_host_awprot),
      .s_axi_awvalid_i(a_host_awvalid),
      .s_axi_awready_o(a_host_awready),
      .s_axi_wdata_i(a_host_wdata),
      .s_axi_wstrb_i(a_host_wstrb),
      .s_axi_wlast_i(a_host_wlast),
      .s_axi_wvalid_i(a_host_wvalid),
      .s_axi_wready_o(a_host_wready),
      .s_axi_bid_o(a_host_bid),
      .s_axi_bresp_o(a_host_bresp),
      .s_axi_bvalid_o(a_host_bvalid),
      .s_axi_bready_i(a_host_bready),
      .s_axi_arid_i(a_host_arid),
      .s_axi_araddr_i(a_host_araddr),
      .s_axi_arlen_i(a_host_arlen),
      .s_axi_arsize_i(a_host_arsize),
      .s_axi_arburst_i(a_host_arburst),
      .s_axi_arcache_i(a_host_arcache),
      .s_axi_arprot_i(a_host_arprot),
      .s_axi_arvalid_i(a_host_arvalid),
      .s_axi_arready_o(a_host_arready),
      .s_axi_rid_o(a_host_rid),
      .s_axi_rdata_o(a_host_rdata),
      .s_axi_rresp_o(a_host_rresp),
      .s_axi_rlast_o(a_host_rlast),
      .s_axi_rvalid_o(a_host_rvalid),
      .s_axi_rready_i(a_host_rready)
  );

  // instance b
  logic [AxilAddrW-1:0] b_axil_awaddr, b_axil_araddr;
  logic [2:0] b_axil_awprot, b_axil_arprot;
  logic b_axil_awvalid, b_axil_awready, b_axil_wvalid, b_axil_wready;
  logic b_axil_bvalid, b_axil_bready, b_axil_arvalid, b_axil_arready;
  logic b_axil_rvalid, b_axil_rready;
  logic [AxilDataW-1:0] b_axil_wdata, b_axil_rdata;
  logic [3:0] b_axil_wstrb;
  logic [1:0] b_axil_bresp, b_axil_rresp;

  logic [DescIdW-1:0] b_desc_awid, b_desc_bid, b_desc_arid, b_desc_rid;
  logic [AxiAddrW-1:0] b_desc_awaddr, b_desc_araddr;
  logic [7:0] b_desc_awlen, b_desc_arlen;
  logic [2:0] b_desc_awsize, b_desc_arsize, b_desc_awprot, b_desc_arprot;
  logic [1:0] b_desc_awburst, b_desc_arburst, b_desc_bresp, b_desc_rresp;
  logic [3:0] b_desc_awcache, b_desc_arcache;
  logic b_desc_awvalid, b_desc_awready, b_desc_wlast, b_desc_wvalid, b_desc_wready;
  logic b_desc_bvalid, b_desc_bready, b_desc_arvalid, b_desc_arready;
  logic b_desc_rlast, b_desc_rvalid, b_desc_rready;
  logic [DescDataW-1:0] b_desc_wdata, b_desc_rdata;
  logic [DescDataW/8-1:0] b_desc_wstrb;

  logic [HostIdW-1:0] b_host_awid, b_host_bid, b_host_arid, b_host_rid;
  logic [AxiAddrW-1:0] b_host_awaddr, b_host_araddr;
  logic [7:0] b_host_awlen, b_host_arlen;
  logic [2:0] b_host_awsize, b_host_arsize, b_host_awprot, b_host_arprot;
  logic [1:0] b_host_awburst, b_host_arburst, b_host_bresp, b_host_rresp;
  logic [3:0] b_host_awcache, b_host_arcache;
  logic b_host_awvalid, b_host_awready, b_host_wlast, b_host_wvalid, b_host_wready;
  logic b_host_bvalid, b_host_bready, b_host_arvalid, b_host_arready;
  logic b_host_rlast, b_host_rvalid, b_host_rready;
  logic [HostDataW-1:0] b_host_wdata, b_host_rdata;
  logic [HostDataW/8-1:0] b_host_wstrb;

  lug_top u_dut_b (
      .clk_i(clk),
      .rst_ni(dut_rst_b_n),
      .s_axil_awaddr_i(b_axil_awaddr),
      .s_axil_awprot_i(b_axil_awprot),
      .s_axil_awvalid_i(b_axil_awvalid),
      .s_axil_awready_o(b_axil_awready),
      .s_axil_wdata_i(b_axil_wdata),
      .s_axil_wstrb_i(b_axil_wstrb),
      .s_axil_wvalid_i(b_axil_wvalid),
      .s_axil_wready_o(b_axil_wready),
      .s_axil_bresp_o(b_axil_bresp),
      .s_axil_bvalid_o(b_axil_bvalid),
      .s_axil_bready_i(b_axil_bready),
      .s_axil_araddr_i(b_axil_araddr),
      .s_axil_arprot_i(b_axil_arprot),
      .s_axil_arvalid_i(b_axil_arvalid),
      .s_axil_arready_o(b_axil_arready),
      .s_axil_rdata_o(b_axil_rdata),
      .s_axil_rresp_o(b_axil_rresp),
      .s_axil_rvalid_o(b_axil_rvalid),
      .s_axil_rready_i(b_axil_rready),
      .m_axi_desc_awid_o(b_desc_awid),
      .m_axi_desc_awaddr_o(b_desc_awaddr),
      .m_axi_desc_awlen_o(b_desc_awlen),
      .m_axi_desc_awsize_o(b_desc_awsize),
      .m_axi_desc_awburst_o(b_desc_awburst),
      .m_axi_desc_awcache_o(b_desc_awcache),
      .m_axi_desc_awprot_o(b_desc_awprot),
      .m_axi_desc_awvalid_o(b_desc_awvalid),
      .m_axi_desc_awready_i(b_desc_awready),
      .m_axi_desc_wdata_o(b_desc_wdata),
      .m_axi_desc_wstrb_o(b_desc_wstrb),
      .m_axi_desc_wlast_o(b_desc_wlast),
      .m_axi_desc_wvalid_o(b_desc_wvalid),
      .m_axi_desc_wready_i(b_desc_wready),
      .m_axi_desc_bid_i(b_desc_bid),
      .m_axi_desc_bresp_i(b_desc_bresp),
      .m_axi_desc_bvalid_i(b_desc_bvalid),
      .m_axi_desc_bready_o(b_desc_bready),
      .m_axi_desc_arid_o(b_desc_arid),
      .m_axi_desc_araddr_o(b_desc_araddr),
      .m_axi_desc_arlen_o(b_desc_arlen),
      .m_axi_desc_arsize_o(b_desc_arsize),
      .m_axi_desc_arburst_o(b_desc_arburst),
      .m_axi_desc_arcache_o(b_desc_arcache),
      .m_axi_desc_arprot_o(b_desc_arprot),
      .m_axi_desc_arvalid_o(b_desc_arvalid),
      .m_axi_desc_arready_i(b_desc_arready),
      .m_axi_desc_rid_i(b_desc_rid),
      .m_axi_desc_rdata_i(b_desc_rdata),
      .m_axi_desc_rresp_i(b_desc_rresp),
      .m_axi_desc_rlast_i(b_desc_rlast),
      .m_axi_desc_rvalid_i(b_desc_rvalid),
      .m_axi_desc_rready_o(b_desc_rready),
      .m_axi_host_awid_o(b_host_awid),
      .m_axi_host_awaddr_o(b_host_awaddr),
      .m_axi_host_awlen_o(b_host_awlen),
      .m_axi_host_awsize_o(b_host_awsize),
      .m_axi_host_awburst_o(b_host_awburst),
      .m_axi_host_awcache_o(b_host_awcache),
      .m_axi_host_awprot_o(b_host_awprot),
      .m_axi_host_awvalid_o(b_host_awvalid),
      .m_axi_host_awready_i(b_host_awready),
      .m_axi_host_wdata_o(b_host_wdata),
      .m_axi_host_wstrb_o(b_host_wstrb),
      .m_axi_host_wlast_o(b_host_wlast),
      .m_axi_host_wvalid_o(b_host_wvalid),
      .m_axi_host_wready_i(b_host_wready),
      .m_axi_host_bid_i(b_host_bid),
      .m_axi_host_bresp_i(b_host_bresp),
      .m_axi_host_bvalid_i(b_host_bvalid),
      .m_axi_host_bready_o(b_host_bready),
      .m_axi_host_arid_o(b_host_arid),
      .m_axi_host_araddr_o(b_host_araddr),
      .m_axi_host_arlen_o(b_host_arlen),
      .m_axi_host_arsize_o(b_host_arsize),
      .m_axi_host_arburst_o(b_host_arburst),
      .m_axi_host_arcache_o(b_host_arcache),
      .m_axi_host_arprot_o(b_host_arprot),
      .m_axi_host_arvalid_o(b_host_arvalid),
      .m_axi_host_arready_i(b_host_arready),
      .m_axi_host_rid_i(b_host_rid),
      .m_axi_host_rdata_i(b_host_rdata),
      .m_axi_host_rresp_i(b_host_rresp),
      .m_axi_host_rlast_i(b_host_rlast),
      .m_axi_host_rvalid_i(b_host_rvalid),
      .m_axi_host_rready_o(b_host_rready),
      .tx_plane_tdata_o(b_tx_tdata),
      .tx_plane_tkeep_o(b_tx_tkeep),
      .tx_plane_tlast_o(b_tx_tlast),
      .tx_plane_tvalid_o(b_tx_tvalid),
      .tx_plane_tready_i(b_tx_tready),
      .rx_plane_tdata_i(b_rx_tdata),
      .rx_plane_tkeep_i(b_rx_tkeep),
      .rx_plane_tlast_i(b_rx_tlast),
      .rx_plane_tuser_i(b_rx_tuser),
      .rx_plane_tvalid_i(b_rx_tvalid),
      .rx_plane_tready_o(b_rx_tready),
      .plane_up_i(b_plane_up),
      .irq_o(irq_b)
  );

  lug_tb_axil_master #(
      .AddrW(AxilAddrW),
      .Name ("axil b"),
      .Seed (64'd2)
  ) u_axil_b (
      .clk_i(clk),
      .rst_ni(rst_b_n),
      .m_axil_awaddr_o(b_axil_awaddr),
      .m_axil_awprot_o(b_axil_awprot),
      .m_axil_awvalid_o(b_axil_awvalid),
      .m_axil_awready_i(b_axil_awready),
      .m_axil_wdata_o(b_axil_wdata),
      .m_axil_wstrb_o(b_axil_wstrb),
      .m_axil_wvalid_o(b_axil_wvalid),
      .m_axil_wready_i(b_axil_wready),
      .m_axil_bresp_i(b_axil_bresp),
      .m_axil_bvalid_i(b_axil_bvalid),
      .m_axil_bready_o(b_axil_bready),
      .m_axil_araddr_o(b_axil_araddr),
      .m_axil_arprot_o(b_axil_arprot),
      .m_axil_arvalid_o(b_axil_arvalid),
      .m_axil_arready_i(b_axil_arready),
      .m_axil_rdata_i(b_axil_rdata),
      .m_axil_rresp_i(b_axil_rresp),
      .m_axil_rvalid_i(b_axil_rvalid),
      .m_axil_rready_o(b_axil_rready)
  );

  lug_tb_axi_mem #(
      .DataW(DescDataW),
      .IdW  (DescIdW),
      .AddrW(AxiAddrW),
      .Name ("desc mem b"),
      .Seed (64'd2)
  ) u_desc_mem_b (
      .clk_i(clk),
      .rst_ni(rst_b_n),
      .s_axi_awid_i(b_desc_awid),
      .s_axi_awaddr_i(b_desc_awaddr),
      .s_axi_awlen_i(b_desc_awlen),
      .s_axi_awsize_i(b_desc_awsize),
      .s_axi_awburst_i(b_desc_awburst),
      .s_axi_awcache_i(b_desc_awcache),
      .s_axi_awprot_i(b_desc_awprot),
      .s_axi_awvalid_i(b_desc_awvalid),
      .s_axi_awready_o(b_desc_awready),
      .s_axi_wdata_i(b_desc_wdata),
      .s_axi_wstrb_i(b_desc_wstrb),
      .s_axi_wlast_i(b_desc_wlast),
      .s_axi_wvalid_i(b_desc_wvalid),
      .s_axi_wready_o(b_desc_wready),
      .s_axi_bid_o(b_desc_bid),
      .s_axi_bresp_o(b_desc_bresp),
      .s_axi_bvalid_o(b_desc_bvalid),
      .s_axi_bready_i(b_desc_bready),
      .s_axi_arid_i(b_desc_arid),
      .s_axi_araddr_i(b_desc_araddr),
      .s_axi_arlen_i(b_desc_arlen),
      .s_axi_arsize_i(b_desc_arsize),
      .s_axi_arburst_i(b_desc_arburst),
      .s_axi_arcache_i(b_desc_arcache),
      .s_axi_arprot_i(b_desc_arprot),
      .s_axi_arvalid_i(b_desc_arvalid),
      .s_axi_arready_o(b_desc_arready),
      .s_axi_rid_o(b_desc_rid),
      .s_axi_rdata_o(b_desc_rdata),
      .s_axi_rresp_o(b_desc_rresp),
      .s_axi_rlast_o(b_desc_rlast),
      .s_axi_rvalid_o(b_desc_rvalid),
      .s_axi_rready_i(b_desc_rready)
  );

  lug_tb_axi_mem #(
      .DataW(HostDataW),
      .IdW  (HostIdW),
      .AddrW(AxiAddrW),
      .Name ("host mem b"),
      .Seed (64'd2)
  ) u_host_mem_b (
      .clk_i(clk),
      .rst_ni(rst_b_n),
      .s_axi_awid_i(b_host_awid),
      .s_axi_awaddr_i(b_host_awaddr),
      .s_axi_awlen_i(b_host_awlen),
      .s_axi_awsize_i(b_host_awsize),
      .s_axi_awburst_i(b_host_awburst),
      .s_axi_awcache_i(b_host_awcache),
      .s_axi_awprot_i(b_host_awprot),
      .s_axi_awvalid_i(b_host_awvalid),
      .s_axi_awready_o(b_host_awready),
      .s_axi_wdata_i(b_host_wdata),
      .s_axi_wstrb_i(b_host_wstrb),
      .s_axi_wlast_i(b_host_wlast),
      .s_axi_wvalid_i(b_host_wvalid),
      .s_axi_wready_o(b_host_wready),
      .s_axi_bid_o(b_host_bid),
      .s_axi_bresp_o(b_host_bresp),
      .s_axi_bvalid_o(b_host_bvalid),
      .s_axi_bready_i(b_host_bready),
      .s_axi_arid_i(b_host_arid),
      .s_axi_araddr_i(b_host_araddr),
      .s_axi_arlen_i(b_host_arlen),
      .s_axi_arsize_i(b_host_arsize),
      .s_axi_arburst_i(b_host_arburst),
      .s_axi_arcache_i(b_host_arcache),
      .s_axi_arprot_i(b_host_arprot),
      .s_axi_arvalid_i(b_host_arvalid),
      .s_axi_arready_o(b_host_arready),
      .s_axi_rid_o(b_host_rid),
      .s_axi_rdata_o(b_host_rdata),
      .s_axi_rresp_o(b_host_rresp),
      .s_axi_rlast_o(b_host_rlast),
      .s_axi_rvalid_o(b_host_rvalid),
      .s_axi_rready_i(b_host_rready)
  );

  // AXI4 master rules the interface adds to the protocol
  always @(posedge clk) begin
    if (rst_a_n)
      check_master_attributes("a", a_desc_awvalid, a_desc_awcache, a_desc_awprot, a_desc_arvalid,
                              a_desc_arcache, a_desc_arprot, a_host_awvalid, a_host_awcache,
                              a_host_awprot, a_host_arvalid, a_host_arcache, a_host_arprot);
    if (rst_b_n)
      check_master_attributes("b", b_desc_awvalid, b_desc_awcache, b_desc_awprot, b_desc_arvalid,
                              b_desc_arcache, b_desc_arprot, b_host_awvalid, b_host_awcache,
                              b_host_awprot, b_host_arvalid, b_host_arcache, b_host_arprot);
  end

  function automatic void check_master_attributes(
      string name, logic desc_awvalid, logic [3:0] desc_awcache, logic [2:0] desc_awprot,
      logic desc_arvalid, logic [3:0] desc_arcache, logic [2:0] desc_arprot, logic host_awvalid,
      logic [3:0] host_awcache, logic [2:0] host_awprot, logic host_arvalid,
      logic [3:0] host_arcache, logic [2:0] host_arprot);
    if ((desc_awvalid && {desc_awcache, desc_awprot} !== 7'b0011_000) ||
        (desc_arvalid && {desc_arcache, desc_arprot} !== 7'b0011_000) ||
        (host_awvalid && {host_awcache, host_awprot} !== 7'b0011_000) ||
        (host_arvalid && {host_arcache, host_arprot} !== 7'b0011_000))
      fail($sformatf("instance %s: AXI4 cache or prot other than 4'b0011 and 3'b000", name));
  endfunction

  // the block leaves reset two cycles after rst_ni rises and its receive
  // planes must be ready from then on, with two cycles of margin here
  initial begin
    for (int direction = 0; direction < 2; direction++)
    for (int plane = 0; plane < Planes; plane++)
    u_fabric.model.sources[direction][plane].ready_grace = 4;
  end

  // seeds of every model follow the simulator's seed
  initial begin
    u_fabric.model.rng.set_seed({$urandom, $urandom});
    u_axil_a.rng.set_seed({$urandom, $urandom});
    u_axil_b.rng.set_seed({$urandom, $urandom});
    u_desc_mem_a.rng.set_seed({$urandom, $urandom});
    u_desc_mem_b.rng.set_seed({$urandom, $urandom});
    u_host_mem_a.rng.set_seed({$urandom, $urandom});
    u_host_mem_b.rng.set_seed({$urandom, $urandom});
  end

  task automatic reset_a(int cycles = 8);
    wait (!power_up);
    @(posedge clk);
    rst_a_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_a_n <= 1'b1;
  endtask

  task automatic reset_b(int cycles = 8);
    wait (!power_up);
    @(posedge clk);
    rst_b_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_b_n <= 1'b1;
  endtask

  task automatic reset_both(int cycles = 8);
    wait (!power_up);
    @(posedge clk);
    rst_a_n <= 1'b0;
    rst_b_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_a_n <= 1'b1;
    rst_b_n <= 1'b1;
  endtask

  function automatic void quiet_checks(bit on);
    u_axil_a.check_reset_quiet = on;
    u_axil_b.check_reset_quiet = on;
    u_desc_mem_a.check_reset_quiet = on;
    u_desc_mem_b.check_reset_quiet = on;
    u_host_mem_a.check_reset_quiet = on;
    u_host_mem_b.check_reset_quiet = on;
    for (int direction = 0; direction < 2; direction++)
    for (int plane = 0; plane < Planes; plane++) begin
      u_fabric.model.sinks[direction][plane].check_reset_quiet   = on;
      u_fabric.model.sources[direction][plane].check_reset_quiet = on;
    end
  endfunction

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // frame dump and its check
  string dump_path = "";

  function automatic void open_dump(string path);
    dump_path = path;
    u_fabric.open_dump(path);
  endfunction

  function automatic void check_dump(bit [5:0] trimmed_dscp);
    string script = plusarg_string("check_script", "dv/scripts/check_frames.py");
    int status;
    if (dump_path == "") begin
      fail("check_dump: no frame dump was opened");
      return;
    end
    u_fabric.close_dump();
    status =
        $system($sformatf("python3 %s %s --trimmed-dscp %0d --reflect", script, dump_path,
                          trimmed_dscp));
    if (status != 0) fail($sformatf("frame checker returned %0d on %s", status, dump_path));
  endfunction

  function automatic void report();
    u_fabric.report();
    $display("%s", u_desc_mem_a.report());
    $display("%s", u_host_mem_a.report());
    $display("%s", u_desc_mem_b.report());
    $display("%s", u_host_mem_b.report());
  endfunction

endmodule
