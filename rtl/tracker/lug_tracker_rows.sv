`include "lug_assert.svh"

module lug_tracker_rows
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // E0 read, E1 capture
    input logic           re_i,
    input logic [QpW-1:0] raddr_i,
    input logic           e1_valid_i,

    // E2 row with the writes of the two previous cycles, and its write-back
    input  logic    [QpW-1:0] e2_qp_i,
    output qp_row_t           row_o,
    output logic              qp_valid_o,
    input  logic              we_i,
    input  qp_row_t           wdata_i,
    input  logic              set_i
);

  qp_row_t rdata;
  qp_row_t e2_row_q;

  lug_ram_1r1w #(
      .Depth          (NumQp),
      .Width          ($bits(qp_row_t)),
      .RegfileMaxDepth(NumQp)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we_i),
      .waddr_i(e2_qp_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i) begin
    if (e1_valid_i) begin
      e2_row_q <= rdata;
    end
  end

  // write log of the two previous cycles
  logic [1:0] log_valid_q;
  logic [1:0][QpW-1:0] log_qp_q;
  qp_row_t [1:0] log_q;

  always_comb begin
    row_o = e2_row_q;
    if (log_valid_q[1] && log_qp_q[1] == e2_qp_i) begin
      row_o = log_q[1];
    end
    if (log_valid_q[0] && log_qp_q[0] == e2_qp_i) begin
      row_o = log_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= '0;
    end else begin
      log_valid_q <= {log_valid_q[0], we_i};
    end
  end

  always_ff @(posedge clk_i) begin
    log_qp_q <= {log_qp_q[0], e2_qp_i};
    log_q    <= {log_q[0], wdata_i};
  end

  // QP valid bits, set by the first QP ready after reset; a QP reset closes
  // the row instead of clearing its bit
  logic [NumQp-1:0] qp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qp_valid_q <= '0;
    end else if (set_i) begin
      qp_valid_q[e2_qp_i] <= 1'b1;
    end
  end

  assign qp_valid_o = qp_valid_q[e2_qp_i];

  `LUG_ASSERT(valid_row_written, !set_i || we_i)

endmodule
