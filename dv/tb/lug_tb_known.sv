`include "lug_assert.svh"

module lug_tb_known
  import lug_cfg_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 s_axil_awready_o,
    input logic                 s_axil_wready_o,
    input logic                 s_axil_bvalid_o,
    input logic                 s_axil_arready_o,
    input logic                 s_axil_rvalid_o,
    input logic                 m_axi_desc_awvalid_o,
    input logic                 m_axi_desc_wvalid_o,
    input logic                 m_axi_desc_bready_o,
    input logic                 m_axi_desc_arvalid_o,
    input logic                 m_axi_desc_rready_o,
    input logic                 m_axi_host_awvalid_o,
    input logic                 m_axi_host_wvalid_o,
    input logic                 m_axi_host_bready_o,
    input logic                 m_axi_host_arvalid_o,
    input logic                 m_axi_host_rready_o,
    input logic [NumPlanes-1:0] tx_plane_tvalid_o,
    input logic [NumPlanes-1:0] rx_plane_tready_o,
    input logic                 irq_o
);

  logic [16+2*NumPlanes-1:0] control;
  logic out_of_reset_q;

  assign control = {
    s_axil_awready_o,
    s_axil_wready_o,
    s_axil_bvalid_o,
    s_axil_arready_o,
    s_axil_rvalid_o,
    m_axi_desc_awvalid_o,
    m_axi_desc_wvalid_o,
    m_axi_desc_bready_o,
    m_axi_desc_arvalid_o,
    m_axi_desc_rready_o,
    m_axi_host_awvalid_o,
    m_axi_host_wvalid_o,
    m_axi_host_bready_o,
    m_axi_host_arvalid_o,
    m_axi_host_rready_o,
    tx_plane_tvalid_o,
    rx_plane_tready_o,
    irq_o
  };

  // checked from the power-up reset edge on, so X is allowed only before it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (out_of_reset_q === 1'b1 && $isunknown(control)) begin
      $error("lug_top control output unknown after reset: %b", control);
    end
  end

endmodule

bind lug_top lug_tb_known u_known (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .s_axil_awready_o    (s_axil_awready_o),
    .s_axil_wready_o     (s_axil_wready_o),
    .s_axil_bvalid_o     (s_axil_bvalid_o),
    .s_axil_arready_o    (s_axil_arready_o),
    .s_axil_rvalid_o     (s_axil_rvalid_o),
    .m_axi_desc_awvalid_o(m_axi_desc_awvalid_o),
    .m_axi_desc_wvalid_o (m_axi_desc_wvalid_o),
    .m_axi_desc_bready_o (m_axi_desc_bready_o),
    .m_axi_desc_arvalid_o(m_axi_desc_arvalid_o),
    .m_axi_desc_rready_o (m_axi_desc_rready_o),
    .m_axi_host_awvalid_o(m_axi_host_awvalid_o),
    .m_axi_host_wvalid_o (m_axi_host_wvalid_o),
    .m_axi_host_bready_o (m_axi_host_bready_o),
    .m_axi_host_arvalid_o(m_axi_host_arvalid_o),
    .m_axi_host_rready_o (m_axi_host_rready_o),
    .tx_plane_tvalid_o   (tx_plane_tvalid_o),
    .rx_plane_tready_o   (rx_plane_tready_o),
    .irq_o               (irq_o)
);
