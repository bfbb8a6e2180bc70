module tb;
  import lug_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;
  bit   host_done;
  bit   desc_done;
  int   rounds = int'(plusarg_int("rounds", 4));
  int   bursts_per_round = int'(plusarg_int("bursts", 40));

  lug_tb_watchdog #(.DefaultCycles(500_000)) u_watchdog (.clk_i(clk));

  axi_mem_pair #(
      .DataW(1024),
      .IdW(8),
      .Interleave(0)
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .rounds(rounds),
      .bursts_per_round(bursts_per_round),
      .done(host_done)
  );

  axi_mem_pair #(
      .DataW(512),
      .IdW(8),
      .Interleave(1)
  ) u_small_host (
      .clk(clk),
      .rst_n(rst_n),
      .rounds(rounds),
      .bursts_per_round(bursts_per_round),
      .done(small_host_done)
  );

  axi_mem_pair #(
      .DataW(256),
      .IdW(4),
      .Interleave(1)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .rounds(rounds),
      .bursts_per_round(bursts_per_round),
      .done(desc_done)
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (host_done && small_host_done && desc_done);
    finish_test();
  end

endmodule
