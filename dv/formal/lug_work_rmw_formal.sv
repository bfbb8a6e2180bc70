module lug_work_rmw_formal #(
    parameter  int unsigned Depth = 8,
    parameter  int unsigned Width = 3,
    parameter  int unsigned Banks = 2,
    parameter  int unsigned Slots = 2,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [AddrW-1:0] rd_addr_i,
    input logic             rd_i,
    input logic             wr_may_i,
    input logic [AddrW-1:0] wr_may_addr_i,
    input logic             wr_i,
    input logic [AddrW-1:0] wr_addr_i,
    input logic [Width-1:0] wr_data_i
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  lug_work_rmw #(
      .Depth(Depth),
      .Width(Width),
      .Banks(Banks),
      .Slots(Slots)
  ) u_rmw (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_addr_i    (rd_addr_i),
      .rd_ok_o      (),
      .rd_i         (rd_i),
      .rdata_o      (),
      .wr_may_i     (wr_may_i),
      .wr_may_addr_i(wr_may_addr_i),
      .wr_i         (wr_i),
      .wr_addr_i    (wr_addr_i),
      .wr_data_i    (wr_data_i)
  );

endmodule
