`include "lug_formal.svh"

// Bound into the work engine's read-modify-write rows. A read must return the
// row as the last write-back left it, whether that write still sits in the
// buffer, is being retired or is in the RAM. In the solver one free row is
// watched; in simulation every row is.
module lug_work_rmw_props #(
    parameter  int unsigned Depth = 8,
    parameter  int unsigned Width = 4,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [AddrW-1:0] rd_addr_i,
    input logic             rd_ok_o,
    input logic             rd_i,
    input logic [Width-1:0] rdata_o,
    input logic             wr_may_i,
    input logic [AddrW-1:0] wr_may_addr_i,
    input logic             wr_i,
    input logic [AddrW-1:0] wr_addr_i,
    input logic [Width-1:0] wr_data_i
);

`ifdef FORMAL
  localparam int unsigned Models = 1;
`else
  localparam int unsigned Models = Depth;
`endif

  logic read_q;
  logic [AddrW-1:0] read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= rd_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      read_addr_q <= rd_addr_i;
    end
  end

  // the engine reads only when admitted and writes back only what it announced
  `LUG_PROP_ASSUME(rmw_env_read_admitted, !rd_i || rd_ok_o)
  `LUG_PROP_ASSUME(rmw_env_read_in_range, !rd_i || 32'(rd_addr_i) < Depth)
  `LUG_PROP_ASSUME(rmw_env_write_in_range, !wr_i || 32'(wr_addr_i) < Depth)
  `LUG_PROP_ASSUME(rmw_env_write_announced, !wr_i || (wr_may_i && wr_may_addr_i == wr_addr_i))

`ifdef FORMAL
  // the watched row has no reset, so it starts free and never changes
  logic [AddrW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end
`endif

  for (genvar m = 0; m < Models; m++) begin : g_row
    logic [AddrW-1:0] row;
    logic written_q;
    logic [Width-1:0] shadow_q;

`ifdef FORMAL
    assign row = watch_q;
`else
    assign row = AddrW'(m);
`endif

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= 1'b0;
      end else if (wr_i && wr_addr_i == row) begin
        written_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_i && wr_addr_i == row) begin
        shadow_q <= wr_data_i;
      end
    end

    `LUG_PROP_ASSERT(rmw_read_current,
                     !(read_q && read_addr_q == row && written_q) || rdata_o === shadow_q)
  end

endmodule
