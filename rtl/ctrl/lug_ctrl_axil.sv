`include "lug_assert.svh"

module lug_ctrl_axil
  import lug_cfg_pkg::*;
  import lug_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // byte offset bits are ignored, every access is a whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    output logic                 wr_valid_o,
    output logic [AxilAddrW-1:0] wr_addr_o,
    output logic [AxilDataW-1:0] wr_data_o,
    output logic [          3:0] wr_strb_o,
    input  logic                 wr_done_i,
    input  logic [          1:0] wr_resp_i,

    output logic                 rd_valid_o,
    output logic [AxilAddrW-1:0] rd_addr_o,
    input  logic                 rd_done_i,
    input  logic [AxilDataW-1:0] rd_data_i,
    input  logic [          1:0] rd_resp_i
);

  logic alive_q;
  logic aw_full_q;
  logic w_full_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic [AxilAddrW-1:0] aw_addr_q;
  logic [AxilDataW-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic ar_full_q;
  logic r_valid_q;
  logic [1:0] r_resp_q;
  logic [AxilDataW-1:0] r_data_q;
  logic [AxilAddrW-1:0] ar_addr_q;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;

  // readies stay low until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign s_axil_awready_o = alive_q && !aw_full_q;
  assign s_axil_wready_o = alive_q && !w_full_q;
  assign s_axil_arready_o = alive_q && !ar_full_q;
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rresp_o = r_resp_q;
  assign s_axil_rdata_o = r_data_q;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign b_take = s_axil_bvalid_o && s_axil_bready_i;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign r_take = s_axil_rvalid_o && s_axil_rready_i;

  assign wr_valid_o = aw_full_q && w_full_q && !b_valid_q;
  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;
  assign wr_strb_o = w_strb_q;
  assign rd_valid_o = ar_full_q && !r_valid_q;
  assign rd_addr_o = ar_addr_q;

  // write channels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RespOkay;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
      end
      if (w_take) begin
        w_full_q <= 1'b1;
      end
      if (wr_valid_o && wr_done_i) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_resp_i;
      end
      if (b_take) begin
        aw_full_q <= 1'b0;
        w_full_q  <= 1'b0;
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr_q <= {s_axil_awaddr_i[AxilAddrW-1:2], 2'b00};
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  // read channels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_resp_q  <= RespOkay;
      r_data_q  <= '0;
    end else begin
      if (ar_take) begin
        ar_full_q <= 1'b1;
      end
      if (rd_valid_o && rd_done_i) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= rd_resp_i;
        r_data_q  <= rd_data_i;
      end
      if (r_take) begin
        ar_full_q <= 1'b0;
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      ar_addr_q <= {s_axil_araddr_i[AxilAddrW-1:2], 2'b00};
    end
  end

  `LUG_ASSERT_KNOWN(axil_valid_known, {s_axil_awvalid_i, s_axil_wvalid_i, s_axil_arvalid_i,
                                       s_axil_bready_i, s_axil_rready_i})
  `LUG_ASSERT_HANDSHAKE(b_hold, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `LUG_ASSERT_HANDSHAKE(r_hold, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rresp_o, s_axil_rdata_o})
  `LUG_ASSERT(done_when_asked, (!wr_done_i || wr_valid_o) && (!rd_done_i || rd_valid_o))
  `LUG_ASSERT(one_write, b_valid_q |-> aw_full_q && w_full_q)
  `LUG_ASSERT(one_read, r_valid_q |-> ar_full_q)

endmodule
