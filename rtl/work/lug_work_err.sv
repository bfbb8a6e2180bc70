`include "lug_assert.svh"

module lug_work_err
  import lug_cfg_pkg::*;
  import lug_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // error requests of the read engine and the completion engine
    input  logic     rd_valid_i,
    output logic     rd_ready_o,
    input  err_req_t rd_i,
    input  logic     cq_valid_i,
    output logic     cq_ready_o,
    input  err_req_t cq_i,

    // to the control interface
    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_req_t err_o
);

  // the choice holds until the request is taken
  logic err_hold_q;
  logic err_owner_q;
  logic err_prefer_q;
  logic err_pick;
  logic err_owner;

  assign err_pick = rd_valid_i && (!cq_valid_i || !err_prefer_q) ? 1'b0 : 1'b1;
  assign err_owner = err_hold_q ? err_owner_q : err_pick;
  assign err_valid_o = err_owner ? cq_valid_i : rd_valid_i;
  assign err_o = err_owner ? cq_i : rd_i;
  assign rd_ready_o = err_ready_i && !err_owner;
  assign cq_ready_o = err_ready_i && err_owner;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_hold_q   <= 1'b0;
      err_owner_q  <= 1'b0;
      err_prefer_q <= 1'b0;
    end else begin
      err_hold_q  <= err_valid_o && !err_ready_i;
      err_owner_q <= err_owner;
      if (err_valid_o && err_ready_i) begin
        err_prefer_q <= !err_owner;
      end
    end
  end

  `LUG_ASSERT_HANDSHAKE(err_hold, err_valid_o, err_ready_i, err_o)

endmodule
