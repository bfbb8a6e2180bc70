module lug_fifo_formal #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 4,
    parameter bit          Ram   = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clr_i,
    input logic             push_valid_i,
    input logic [Width-1:0] push_data_i,
    input logic             pop_ready_i
);

  // the first cycle is in reset; no other state starts known
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // outputs are observed by the bound properties
  if (Ram) begin : g_fifo_ram
    lug_fifo_ram #(
        .Depth     (Depth),
        .Width     (Width),
        .ForceFlops(1'b1)
    ) u_fifo_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (clr_i),
        .push_valid_i(push_valid_i),
        .push_ready_o(),
        .push_data_i (push_data_i),
        .pop_valid_o (),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (),
        .count_o     ()
    );
  end else begin : g_fifo
    lug_fifo #(
        .Depth(Depth),
        .Width(Width)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (clr_i),
        .push_valid_i(push_valid_i),
        .push_ready_o(),
        .push_data_i (push_data_i),
        .pop_valid_o (),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (),
        .count_o     ()
    );
  end

endmodule
