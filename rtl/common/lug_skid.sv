`include "lug_assert.svh"

module lug_skid #(
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  logic out_valid_q;
  logic [Width-1:0] out_data_q;
  logic skid_valid_q;
  logic [Width-1:0] skid_data_q;
  logic in_ready_q;
  logic accept;
  logic out_free;

  assign accept   = in_valid_i && in_ready_q;
  assign out_free = out_ready_i || !out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q  <= skid_valid_q || accept;
        skid_valid_q <= 1'b0;
        in_ready_q   <= 1'b1;
      end else if (accept) begin
        skid_valid_q <= 1'b1;
        in_ready_q   <= 1'b0;
      end else begin
        in_ready_q <= !skid_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!out_free && accept) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  `LUG_ASSERT_KNOWN(control_known, {in_valid_i, out_ready_i})
  `LUG_ASSERT(no_overflow, !in_ready_q || !skid_valid_q)
  `LUG_ASSERT(skid_only_when_stalled, !skid_valid_q || out_valid_q)
  `LUG_ASSERT_HANDSHAKE(in_hold, in_valid_i, in_ready_o, in_data_i)
  `LUG_ASSERT_HANDSHAKE(out_hold, out_valid_o, out_ready_i, out_data_o)

endmodule
