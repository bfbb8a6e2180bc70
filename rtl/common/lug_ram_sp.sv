`include "lug_assert.svh"

module lug_ram_sp #(
    parameter  int unsigned Depth       = 256,
    parameter  int unsigned Width       = 32,
    parameter  bit          ForceFlops  = 1'b0,
    parameter  bit          ForceMacros = 1'b0,
    parameter  int unsigned FlopMaxBits = 4096,
    localparam int unsigned AddrW       = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // macro table, index order as in lug_ram_sp_tile
  localparam int unsigned NumMacros = 9;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 64;
      2: return 2048;
      3: return 256;
      4: return 256;
      5: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 256;
      2: return 39;
      3: return 32;
      4: return 34;
      5: return 64;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  // footprint in um2 with the placement halo, plus 100 for the tile's share of
  // read mux and routing so that a few large macros beat many small ones
  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 3378;
      1: return 1992;
      2: return 4251;
      3: return 669;
      4: return 695;
      5: return 630;
      6: return 245;
      7: return 271;
      default: return 286;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned kind);
    return ((Depth + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((Width + macro_width(kind) - 1) / macro_width(kind));
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < NumMacros; kind++) begin
      if (tile_count(kind) * macro_area(kind) < tile_count(best) * macro_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  // larger arrays go to the grid of macros with the least footprint
  localparam bit UseMacros = !ForceFlops && (ForceMacros || Depth * Width > FlopMaxBits);

  if (UseMacros) begin : g_macro
    localparam int unsigned Macro = best_macro();
    localparam int unsigned TileDepth = macro_depth(Macro);
    localparam int unsigned TileWidth = macro_width(Macro);
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [TileAddrW-1:0] tile_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] read_row_q;
    logic [PadWidth-1:0] wdata_pad;
    // rows padded to a power of two so that the read mux never runs past its end
    logic [2**RowW-1:0][PadWidth-1:0] row_rdata;
    // pad columns past Width are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadWidth-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // address split
    if (AddrW > TileAddrW) begin : g_rows
      assign tile_addr = addr_i[TileAddrW-1:0];
      assign row = RowW'(addr_i[AddrW-1:TileAddrW]);
    end else begin : g_one_row
      assign tile_addr = TileAddrW'(addr_i);
      assign row = '0;
    end

    assign wdata_pad = PadWidth'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        lug_ram_sp_tile #(
            .Macro(Macro),
            .AddrW(TileAddrW),
            .Width(TileWidth)
        ) u_tile (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .req_i  (req_i && row == RowW'(r)),
            .we_i   (we_i),
            .addr_i (tile_addr),
            .wdata_i(wdata_pad[c*TileWidth+:TileWidth]),
            .rdata_o(row_rdata[r][c*TileWidth+:TileWidth])
        );
      end
    end

    for (genvar r = Rows; r < 2 ** RowW; r++) begin : g_pad_row
      assign row_rdata[r] = '0;
    end

    // read row select
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_pad = row_rdata[read_row_q];

    assign rdata_o   = rdata_pad[Width-1:0];

  end else begin : g_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `LUG_ASSERT_KNOWN(req_known, req_i)
  `LUG_ASSERT_KNOWN(access_known, !req_i || !$isunknown({we_i, addr_i}))
  `LUG_ASSERT(addr_in_range, !req_i || 32'(addr_i) < Depth)

endmodule
