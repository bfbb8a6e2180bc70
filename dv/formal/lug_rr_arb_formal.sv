module lug_rr_arb_formal #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         take_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  logic first_q = 1'b1;
  logic gnt_valid;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  lug_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .advance_i  (take_i && gnt_valid),
      .gnt_o      (),
      .gnt_idx_o  (),
      .gnt_valid_o(gnt_valid)
  );

endmodule
