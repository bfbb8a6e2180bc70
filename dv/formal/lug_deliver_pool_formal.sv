module lug_deliver_pool_formal
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_deliver_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [StashW-1:0] take_i,
    input logic              release_valid_i,
    input dl_release_t       release_i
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

  lug_deliver_pool u_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stash_o        (),
      .stash_count_o  (),
      .take_i         (take_i),
      .release_valid_i(release_valid_i),
      .release_i      (release_i),
      .release_room_o (),
      .free_o         (),
      .used_o         ()
  );

endmodule
