module tb_ram_1r1w_harness #(
    parameter int unsigned Depth       = 64,
    parameter int unsigned Width       = 32,
    parameter bit          ForceFlops  = 1'b0,
    parameter bit          ForceMacros = 1'b0,
    parameter int          ExpectMacro = -1,
    parameter bit          ExpectBanks = 1'b0,
    parameter bit          RingOrder   = 1'b1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   reads_o,
    output int   errors_o
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic we;
  logic re;
  logic [AddrW-1:0] waddr;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  lug_ram_1r1w #(
      .Depth      (Depth),
      .Width      (Width),
      .ForceFlops (ForceFlops),
      .ForceMacros(ForceMacros)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  logic [Width-1:0] model[Depth];
  bit written[Depth];
  logic [Width-1:0] expected;
  bit expect_valid;
  logic [AddrW-1:0] write_ring;
  logic [AddrW-1:0] read_ring;

  function automatic logic [Width-1:0] random_word();
    logic [(Width+31)/32*32-1:0] word;
    for (int i = 0; i < (Width + 31) / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word[Width-1:0];
  endfunction

  function automatic logic [AddrW-1:0] random_addr();
    if (Depth > 16 && $urandom_range(1) != 0) begin
      return AddrW'($urandom_range(15));
    end
    return AddrW'($urandom_range(Depth - 1));
  endfunction

  initial begin
    reads_o  = 0;
    errors_o = 0;
    if (ExpectBanks && !dut.UseBanks) begin
      $error("%m: banks expected");
      errors_o++;
    end
  end

  if (ExpectMacro >= 0) begin : g_shape
    initial begin
      if (dut.g_macro.Macro != ExpectMacro) begin
        $error("%m: macro %0d chosen, %0d expected", dut.g_macro.Macro, ExpectMacro);
      end
    end
  end

  // Banked RAMs are driven in ring order, as their rule allows, or at random
  // with every write dropped that would overflow the write buffer; a model of
  // that buffer decides.
  logic [AddrW-1:0] random_waddr_q;
  logic [AddrW-1:0] random_raddr_q;
  logic [AddrW-1:0] last_waddr_q;
  logic want_write_q;
  logic held_q;
  logic held_bank_q;
  logic retire;
  logic direct;

  assign waddr = (ExpectBanks && RingOrder) ? write_ring : random_waddr_q;
  assign raddr = (ExpectBanks && RingOrder) ? read_ring : random_raddr_q;

  assign retire = held_q && !(re && raddr[0] == held_bank_q);
  assign direct = want_write_q && !(re && raddr[0] == waddr[0]) &&
      !(retire && held_bank_q == waddr[0]);
  assign we = want_write_q && (!ExpectBanks || RingOrder || direct || !held_q || retire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_bank_q <= 1'b0;
    end else begin
      held_q <= (we && !direct) || (held_q && !retire);
      if (we && !direct) begin
        held_bank_q <= waddr[0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_write_q   <= 1'b0;
      re             <= 1'b0;
      wdata          <= '0;
      random_waddr_q <= '0;
      random_raddr_q <= '0;
      last_waddr_q   <= '0;
      write_ring     <= '0;
      read_ring      <= AddrW'(Depth / 2);
    end else begin
      want_write_q   <= run_i && $urandom_range(2) != 0;
      re             <= run_i && $urandom_range(2) != 0;
      wdata          <= random_word();
      random_waddr_q <= random_addr();
      case ($urandom_range(
          3
      ))
        0: random_raddr_q <= random_addr();
        1: random_raddr_q <= last_waddr_q;
        default: random_raddr_q <= random_addr() & AddrW'(7);
      endcase
      if (we) begin
        last_waddr_q <= waddr;
        write_ring   <= (32'(write_ring) == Depth - 1) ? '0 : write_ring + 1'b1;
      end
      if (re) begin
        read_ring <= (32'(read_ring) == Depth - 1) ? '0 : read_ring + 1'b1;
      end
    end
  end

  // The word written in the reading cycle is not compared, because its
  // value is left open by the wrapper's contract.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_valid <= 1'b0;
      written <= '{default: 1'b0};
    end else begin
      if (expect_valid && rdata !== expected) begin
        $error("%m: read data %h, expected %h", rdata, expected);
        errors_o++;
      end
      if (re) begin
        expect_valid <= written[raddr] && !(we && waddr == raddr);
        expected <= model[raddr];
        reads_o++;
      end
      if (we) begin
        model[waddr]   <= wdata;
        written[waddr] <= 1'b1;
      end
    end
  end

endmodule
