module lug_ctrl_qp_formal
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_ctrl_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic     [NumErrSrcs-1:0] err_valid_i,
    input err_req_t [NumErrSrcs-1:0] err_i,
    input logic                      cmd_valid_i,
    input qp_cmd_t                   cmd_i,
    input logic                      state_rd_req_i,
    input logic     [       QpW-1:0] state_rd_qp_i,
    input logic     [  NumUnits-1:0] qp_evt_ready_i,
    input logic                      own_evt_ready_i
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

  // outputs are observed by the bound properties
  lug_ctrl_qp u_qp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .err_valid_i     (err_valid_i),
      .err_ready_o     (),
      .err_i           (err_i),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_i           (cmd_i),
      .cmd_done_o      (),
      .cmd_refused_o   (),
      .state_rd_req_i  (state_rd_req_i),
      .state_rd_qp_i   (state_rd_qp_i),
      .state_rd_gnt_o  (),
      .state_rd_valid_o(),
      .state_rd_o      (),
      .qp_evt_valid_o  (),
      .qp_evt_ready_i  (qp_evt_ready_i),
      .qp_evt_o        (),
      .own_evt_valid_o (),
      .own_evt_ready_i (own_evt_ready_i),
      .own_evt_o       (),
      .err_dropped_o   ()
  );

endmodule
