`include "lug_assert.svh"

// A read of the address written in the same cycle returns the old word. No
// caller may rely on that, because a macro's collision behaviour is not
// characterized; NoCollision turns the rule into an assertion.
module lug_ram_1r1w #(
    parameter  int unsigned Depth           = 256,
    parameter  int unsigned Width           = 32,
    parameter  bit          ForceFlops      = 1'b0,
    parameter  bit          ForceMacros     = 1'b0,
    parameter  bit          NoCollision     = 1'b0,
    parameter  int unsigned FlopMaxBits     = 4096,
    parameter  int unsigned RegfileMaxDepth = 512,
    localparam int unsigned AddrW           = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // register-file table, index order as in lug_ram_1r1w_tile
  localparam int unsigned NumMacros = 3;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // footprint in um2 with the placement halo, plus 100 for the tile's share of
  // read mux and routing so that a few large macros beat many small ones
  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 565;
      1: return 496;
      default: return 310;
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

  // register files up to RegfileMaxDepth words, two single-port banks beyond
  localparam bit UseMacros = !ForceFlops && (ForceMacros || Depth * Width > FlopMaxBits);
  localparam bit UseBanks = UseMacros && Depth > RegfileMaxDepth;

  if (UseBanks) begin : g_banks
    // A write to the bank being read waits in a one-word buffer and retires
    // in the next cycle that leaves its bank free. Reads and writes that each
    // step through consecutive addresses (a FIFO or a ring) never fill it;
    // any other pattern must keep write_buffer_free true. A held write is
    // dropped by reset, like every other content that reset leaves undefined.
    localparam int unsigned BankDepth = (Depth + 1) / 2;
    localparam int unsigned BankAddrW = (BankDepth > 1) ? $clog2(BankDepth) : 1;

    logic read_bank;
    logic write_bank;
    logic held_valid_q;
    logic [AddrW-1:0] held_addr_q;
    logic [Width-1:0] held_data_q;
    logic held_bank;
    logic retire_held;
    logic write_direct;
    logic write_held;
    logic read_bank_q;
    logic forward_q;
    logic [Width-1:0] forward_data_q;
    logic [1:0] bank_req;
    logic [1:0] bank_we;
    logic [1:0][BankAddrW-1:0] bank_addr;
    logic [1:0][Width-1:0] bank_wdata;
    logic [1:0][Width-1:0] bank_rdata;

    assign read_bank = raddr_i[0];
    assign write_bank = waddr_i[0];
    assign held_bank = held_addr_q[0];

    // write scheduling
    assign retire_held = held_valid_q && !(re_i && read_bank == held_bank);
    assign write_direct = we_i && !(re_i && read_bank == write_bank) &&
        !(retire_held && held_bank == write_bank);
    assign write_held = we_i && !write_direct;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      always_comb begin
        bank_req[b] = 1'b0;
        bank_we[b] = 1'b0;
        bank_addr[b] = BankAddrW'(raddr_i >> 1);
        bank_wdata[b] = held_data_q;
        if (re_i && read_bank == b[0]) begin
          bank_req[b] = 1'b1;
        end else if (retire_held && held_bank == b[0]) begin
          bank_req[b]  = 1'b1;
          bank_we[b]   = 1'b1;
          bank_addr[b] = BankAddrW'(held_addr_q >> 1);
        end else if (write_direct && write_bank == b[0]) begin
          bank_req[b] = 1'b1;
          bank_we[b] = 1'b1;
          bank_addr[b] = BankAddrW'(waddr_i >> 1);
          bank_wdata[b] = wdata_i;
        end
      end

      lug_ram_sp #(
          .Depth      (BankDepth),
          .Width      (Width),
          .ForceMacros(ForceMacros),
          .FlopMaxBits(FlopMaxBits)
      ) u_bank (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (bank_req[b]),
          .we_i   (bank_we[b]),
          .addr_i (bank_addr[b]),
          .wdata_i(bank_wdata[b]),
          .rdata_o(bank_rdata[b])
      );
    end

    // write buffer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_valid_q <= 1'b0;
      end else begin
        held_valid_q <= write_held || (held_valid_q && !retire_held);
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_held) begin
        held_addr_q <= waddr_i;
        held_data_q <= wdata_i;
      end
    end

    // read of the held word
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= 1'b0;
        forward_q   <= 1'b0;
      end else if (re_i) begin
        read_bank_q <= read_bank;
        forward_q   <= held_valid_q && held_addr_q == raddr_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        forward_data_q <= held_data_q;
      end
    end

    assign rdata_o = forward_q ? forward_data_q : bank_rdata[read_bank_q];

    `LUG_ASSERT(write_buffer_free, !write_held || !held_valid_q || retire_held)

  end else if (UseMacros) begin : g_macro
    localparam int unsigned Macro = best_macro();
    localparam int unsigned TileDepth = macro_depth(Macro);
    localparam int unsigned TileWidth = macro_width(Macro);
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [TileAddrW-1:0] tile_waddr;
    logic [TileAddrW-1:0] tile_raddr;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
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
      assign tile_waddr = waddr_i[TileAddrW-1:0];
      assign tile_raddr = raddr_i[TileAddrW-1:0];
      assign write_row  = RowW'(waddr_i[AddrW-1:TileAddrW]);
      assign read_row   = RowW'(raddr_i[AddrW-1:TileAddrW]);
    end else begin : g_one_row
      assign tile_waddr = TileAddrW'(waddr_i);
      assign tile_raddr = TileAddrW'(raddr_i);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    assign wdata_pad = PadWidth'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        lug_ram_1r1w_tile #(
            .Macro(Macro),
            .AddrW(TileAddrW),
            .Width(TileWidth)
        ) u_tile (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .we_i   (we_i && write_row == RowW'(r)),
            .waddr_i(tile_waddr),
            .wdata_i(wdata_pad[c*TileWidth+:TileWidth]),
            .re_i   (re_i && read_row == RowW'(r)),
            .raddr_i(tile_raddr),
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
      end else if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_pad = row_rdata[read_row_q];

    assign rdata_o   = rdata_pad[Width-1:0];

  end else begin : g_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `LUG_ASSERT_KNOWN(enable_known, {we_i, re_i})
  `LUG_ASSERT_KNOWN(write_known, !we_i || !$isunknown(waddr_i))
  `LUG_ASSERT_KNOWN(read_known, !re_i || !$isunknown(raddr_i))
  `LUG_ASSERT(waddr_in_range, !we_i || 32'(waddr_i) < Depth)
  `LUG_ASSERT(raddr_in_range, !re_i || 32'(raddr_i) < Depth)
  `LUG_ASSERT(no_collision, !NoCollision || !(we_i && re_i && waddr_i == raddr_i))
  `LUG_COVER(collision, we_i && re_i && waddr_i == raddr_i)

endmodule
