module lug_sched_tags_formal
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             alloc_valid_i,
    input logic [ PosW-1:0] alloc_pos_i,
    input logic [  LineW:0] alloc_lines_i,
    input logic             tag_valid_i,
    input line_tag_t        tag_i,
    input logic             look_valid_i,
    input logic             look_load_i,
    input logic [LineW-1:0] look_line_i,
    input logic [  QpW-1:0] look_qp_i,
    input logic [ PsnW-1:0] look_psn_i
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

  lug_sched_tags u_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_pos_i  (alloc_pos_i),
      .alloc_lines_i(alloc_lines_i),
      .tag_valid_i  (tag_valid_i),
      .tag_i        (tag_i),
      .look_valid_i (look_valid_i),
      .look_load_i  (look_load_i),
      .look_line_i  (look_line_i),
      .look_qp_i    (look_qp_i),
      .look_psn_i   (look_psn_i),
      .look_match_o (),
      .look_lap_o   ()
  );

endmodule
