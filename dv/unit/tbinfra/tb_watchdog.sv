module tb;
  import lug_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  lug_tb_watchdog #(.DefaultCycles(1_000)) u_guard (.clk_i(clk));
  lug_tb_watchdog #(.DefaultCycles(1_000)) u_probe (.clk_i(clk));

  initial begin
    u_probe.fatal = 0;
    u_probe.set_limit(100);
    repeat (90) @(posedge clk);
    if (u_probe.expired) fail("watchdog expired early");
    repeat (20) @(posedge clk);
    if (!u_probe.expired) fail("watchdog did not expire after 100 cycles");
    if (u_guard.limit != 1_000) fail($sformatf("guard limit %0d", u_guard.limit));
    finish_test();
  end

endmodule
