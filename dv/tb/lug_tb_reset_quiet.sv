module lug_tb_reset_quiet
  import lug_tb_pkg::*;
#(
    parameter int Width = 1,
    parameter string Name = "reset",
    parameter bit UnknownFails = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] quiet_i
);

  // An unknown bit passes unless UnknownFails is set, because a block whose
  // reset has not yet seen an edge holds unknown outputs until the first edge.
  lug_tb_log log = new(Name);
  bit enable = 1;

  always @(posedge clk_i)
    if (enable && !rst_ni && (UnknownFails ? quiet_i !== '0 : (|quiet_i) === 1'b1))
      log.error($sformatf("ready or valid not low in reset: %b", quiet_i));

endmodule
