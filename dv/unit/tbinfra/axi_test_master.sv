module axi_test_master
  import lug_tb_pkg::*;
  import lug_tb_axi_pkg::*;
  import axi_test_pkg::*;
#(
    parameter int DataW = 256,
    parameter int IdW = 4,
    parameter int AddrW = 64,
    parameter bit [63:0] Seed = 64'd1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [  IdW-1:0] m_axi_awid_o,
    output logic [AddrW-1:0] m_axi_awaddr_o,
    output logic [      7:0] m_axi_awlen_o,
    output logic [      2:0] m_axi_awsize_o,
    output logic [      1:0] m_axi_awburst_o,
    output logic             m_axi_awvalid_o,
    input  logic             m_axi_awready_i,

    output logic [  DataW-1:0] m_axi_wdata_o,
    output logic [DataW/8-1:0] m_axi_wstrb_o,
    output logic               m_axi_wlast_o,
    output logic               m_axi_wvalid_o,
    input  logic               m_axi_wready_i,

    input  logic [IdW-1:0] m_axi_bid_i,
    input  logic [    1:0] m_axi_bresp_i,
    input  logic           m_axi_bvalid_i,
    output logic           m_axi_bready_o,

    output logic [  IdW-1:0] m_axi_arid_o,
    output logic [AddrW-1:0] m_axi_araddr_o,
    output logic [      7:0] m_axi_arlen_o,
    output logic [      2:0] m_axi_arsize_o,
    output logic [      1:0] m_axi_arburst_o,
    output logic             m_axi_arvalid_o,
    input  logic             m_axi_arready_i,

    input  logic [  IdW-1:0] m_axi_rid_i,
    input  logic [DataW-1:0] m_axi_rdata_i,
    input  logic [      1:0] m_axi_rresp_i,
    input  logic             m_axi_rlast_i,
    input  logic             m_axi_rvalid_i,
    output logic             m_axi_rready_o
);

  localparam int StrbW = DataW / 8;

  typedef struct {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;
  } beat_t;

  lug_tb_rng rng = new(Seed);
  int unsigned valid_ppm = 700_000;
  int unsigned ready_ppm = 700_000;
  bit engine_on = 1;

  // expected memory, kept as the master's own view
  byte unsigned expected[longint unsigned];

  axi_test_burst aw_queue[$];
  beat_t w_queue[$];
  axi_test_burst ar_queue[$];
  axi_test_burst writes_open[$];
  axi_test_burst reads_open[$];
  int completion_order[$];
  longint writes_done = 0;
  longint reads_done = 0;
  longint beats_checked = 0;
  longint serial = 0;
  bit aw_busy = 0;
  bit w_busy = 0;
  bit ar_busy = 0;

  function automatic byte unsigned expected_byte(longint unsigned address);
    return expected.exists(address) ? expected[address] : 8'h00;
  endfunction

  // the expected memory takes the strobed bytes unless an error is expected
  function automatic void post_write(axi_test_burst item);
    item.is_write = 1;
    item.serial = serial++;
    item.data = new[(item.len + 1) * StrbW];
    item.strobe = new[(item.len + 1) * StrbW];
    for (int index = 0; index <= item.len; index++) begin
      int first;
      int last;
      beat_t beat;
      longint unsigned base = (item.beat_address(index) / StrbW) * StrbW;
      item.lanes(index, StrbW, first, last);
      beat.data = '0;
      beat.strb = '0;
      for (int lane = first; lane <= last; lane++) begin
        byte unsigned value = 8'(rng.next());
        bit strobe = rng.chance(item.strobe_ppm);
        item.data[index*StrbW+lane] = value;
        item.strobe[index*StrbW+lane] = strobe;
        beat.data[8*lane+:8] = value;
        beat.strb[lane] = strobe;
        if (strobe && item.expect_resp == RespOkay) expected[base+lane] = value;
      end
      beat.last = index == item.len;
      w_queue.push_back(beat);
    end
    aw_queue.push_back(item);
    writes_open.push_back(item);
  endfunction

  function automatic void post_read(axi_test_burst item);
    item.is_write = 0;
    item.serial = serial++;
    item.data = new[(item.len + 1) * StrbW];
    for (int index = 0; index <= item.len; index++) begin
      int first;
      int last;
      longint unsigned base = (item.beat_address(index) / StrbW) * StrbW;
      item.lanes(index, StrbW, first, last);
      for (int lane = first; lane <= last; lane++)
      item.data[index*StrbW+lane] = expected_byte(base + lane);
    end
    ar_queue.push_back(item);
    reads_open.push_back(item);
  endfunction

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        writes_open.size() == 0 && reads_open.size() == 0 && !aw_busy && !w_busy && !ar_busy;
  endfunction

  task automatic wait_idle(int limit = 200_000);
    int waited = 0;
    while (!idle() && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    if (!idle())
      fail($sformatf(
           "master not idle after %0d cycles: %0d writes and %0d reads open",
           limit,
           writes_open.size(),
           reads_open.size()
           ));
  endtask

  function automatic int oldest_with_id(bit is_write, int id);
    if (is_write) begin
      foreach (writes_open[index]) if (writes_open[index].id == id) return index;
    end else begin
      foreach (reads_open[index]) if (reads_open[index].id == id) return index;
    end
    return -1;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      m_axi_awvalid_o <= 1'b0;
      m_axi_wvalid_o  <= 1'b0;
      m_axi_arvalid_o <= 1'b0;
      m_axi_bready_o  <= 1'b0;
      m_axi_rready_o  <= 1'b0;
      aw_busy = 0;
      w_busy  = 0;
      ar_busy = 0;
    end else if (engine_on) begin
      // handshakes of this edge
      if (aw_busy && m_axi_awready_i) aw_busy = 0;
      if (w_busy && m_axi_wready_i) w_busy = 0;
      if (ar_busy && m_axi_arready_i) ar_busy = 0;

      if (m_axi_bvalid_i && m_axi_bready_o) begin
        automatic int index = oldest_with_id(1'b1, int'(m_axi_bid_i));
        if (index < 0) begin
          fail($sformatf("write response for id %0d with no write open", m_axi_bid_i));
        end else begin
          automatic axi_test_burst item = writes_open[index];
          if (m_axi_bresp_i !== item.expect_resp)
            fail($sformatf(
                 "bresp %b for the write at %h, expected %b",
                 m_axi_bresp_i,
                 item.address,
                 item.expect_resp
                 ));
          writes_open.delete(index);
          writes_done++;
        end
      end

      if (m_axi_rvalid_i && m_axi_rready_o) begin
        automatic int index = oldest_with_id(1'b0, int'(m_axi_rid_i));
        if (index < 0) begin
          fail($sformatf("read data for id %0d with no read open", m_axi_rid_i));
        end else begin
          automatic axi_test_burst item = reads_open[index];
          int first;
          int last;
          item.lanes(item.beat, StrbW, first, last);
          for (int lane = first; lane <= last; lane++) begin
            if (m_axi_rdata_i[8*lane+:8] !== item.data[item.beat*StrbW+lane]) begin
              fail($sformatf(
                   "read at %h beat %0d lane %0d: %h, expected %h",
                   item.address,
                   item.beat,
                   lane,
                   m_axi_rdata_i[8*lane+:8],
                   item.data[item.beat*StrbW+lane]
                   ));
              break;
            end
          end
          if (m_axi_rresp_i !== item.expect_resp)
            fail($sformatf(
                 "rresp %b for the read at %h, expected %b",
                 m_axi_rresp_i,
                 item.address,
                 item.expect_resp
                 ));
          if (m_axi_rlast_i !== (item.beat == item.len))
            fail($sformatf("rlast %b on beat %0d of %0d", m_axi_rlast_i, item.beat, item.len + 1));
          beats_checked++;
          item.beat++;
          if (item.beat > item.len) begin
            completion_order.push_back(int'(item.serial));
            reads_open.delete(index);
            reads_done++;
          end
        end
      end

      // next offers
      if (!aw_busy && aw_queue.size() > 0 && rng.chance(valid_ppm)) begin
        automatic axi_test_burst item = aw_queue.pop_front();
        m_axi_awid_o <= IdW'(item.id);
        m_axi_awaddr_o <= AddrW'(item.address);
        m_axi_awlen_o <= 8'(item.len);
        m_axi_awsize_o <= 3'(item.size);
        m_axi_awburst_o <= BurstIncr;
        aw_busy = 1;
      end
      if (!w_busy && w_queue.size() > 0 && rng.chance(valid_ppm)) begin
        automatic beat_t beat = w_queue.pop_front();
        m_axi_wdata_o <= beat.data;
        m_axi_wstrb_o <= beat.strb;
        m_axi_wlast_o <= beat.last;
        w_busy = 1;
      end
      if (!ar_busy && ar_queue.size() > 0 && rng.chance(valid_ppm)) begin
        automatic axi_test_burst item = ar_queue.pop_front();
        m_axi_arid_o <= IdW'(item.id);
        m_axi_araddr_o <= AddrW'(item.address);
        m_axi_arlen_o <= 8'(item.len);
        m_axi_arsize_o <= 3'(item.size);
        m_axi_arburst_o <= BurstIncr;
        ar_busy = 1;
      end
      m_axi_awvalid_o <= aw_busy;
      m_axi_wvalid_o  <= w_busy;
      m_axi_arvalid_o <= ar_busy;
      m_axi_bready_o  <= rng.chance(ready_ppm);
      m_axi_rready_o  <= rng.chance(ready_ppm);
    end
  end

  initial begin
    m_axi_awvalid_o = 1'b0;
    m_axi_wvalid_o = 1'b0;
    m_axi_arvalid_o = 1'b0;
    m_axi_bready_o = 1'b0;
    m_axi_rready_o = 1'b0;
    m_axi_awid_o = '0;
    m_axi_awaddr_o = '0;
    m_axi_awlen_o = '0;
    m_axi_awsize_o = '0;
    m_axi_awburst_o = BurstIncr;
    m_axi_wdata_o = '0;
    m_axi_wstrb_o = '0;
    m_axi_wlast_o = 1'b0;
    m_axi_arid_o = '0;
    m_axi_araddr_o = '0;
    m_axi_arlen_o = '0;
    m_axi_arsize_o = '0;
    m_axi_arburst_o = BurstIncr;
  end

endmodule
