module tb_ram_sp_harness #(
    parameter int unsigned Depth       = 64,
    parameter int unsigned Width       = 32,
    parameter bit          ForceFlops  = 1'b0,
    parameter bit          ForceMacros = 1'b0,
    parameter int          ExpectMacro = -1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   reads_o,
    output int   errors_o
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic req;
  logic we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  lug_ram_sp #(
      .Depth      (Depth),
      .Width      (Width),
      .ForceFlops (ForceFlops),
      .ForceMacros(ForceMacros)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // contents are not relied on after a reset
  logic [Width-1:0] model[Depth];
  bit written[Depth];
  logic [Width-1:0] expected;
  bit expect_valid;

  function automatic logic [Width-1:0] random_word();
    logic [(Width+31)/32*32-1:0] word;
    for (int i = 0; i < (Width + 31) / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word[Width-1:0];
  endfunction

  initial begin
    reads_o  = 0;
    errors_o = 0;
  end

  if (ExpectMacro >= 0) begin : g_shape
    initial begin
      if (dut.g_macro.Macro != ExpectMacro) begin
        $error("%m: macro %0d chosen, %0d expected", dut.g_macro.Macro, ExpectMacro);
      end
    end
  end

  // stimulus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req   <= 1'b0;
      we    <= 1'b0;
      addr  <= '0;
      wdata <= '0;
    end else begin
      req <= run_i && $urandom_range(3) != 0;
      we <= 1'($urandom_range(1));
      // a small address window makes reads hit written words
      addr <= AddrW'($urandom_range(
          Depth - 1
      ) % ((Depth > 16 && $urandom_range(
          1
      ) != 0) ? 16 : Depth));
      wdata <= random_word();
    end
  end

  // checker
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_valid <= 1'b0;
      written <= '{default: 1'b0};
    end else begin
      if (expect_valid && rdata !== expected) begin
        $error("%m: read data %h, expected %h", rdata, expected);
        errors_o++;
      end
      if (req && !we) begin
        expect_valid <= written[addr];
        expected <= model[addr];
        reads_o++;
      end
      if (req && we) begin
        model[addr]   <= wdata;
        written[addr] <= 1'b1;
      end
    end
  end

endmodule
