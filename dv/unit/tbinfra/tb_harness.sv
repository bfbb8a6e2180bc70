module tb;
  import lug_tb_pkg::*;

  tb_top #(.WatchdogCycles(20_000)) u_top ();

  // reset rules at the ports, with each instance also reset alone
  initial begin
    u_top.wait_cycles(10);
    u_top.rst_a_n <= 1'b1;
    u_top.rst_b_n <= 1'b1;
    u_top.wait_cycles(500);
    check_ready("both out of reset", u_top.a_rx_tready, u_top.b_rx_tready);

    u_top.reset_a(10);
    u_top.wait_cycles(200);
    check_ready("after a reset of a", u_top.a_rx_tready, u_top.b_rx_tready);

    u_top.reset_b(10);
    u_top.wait_cycles(200);
    check_ready("after a reset of b", u_top.a_rx_tready, u_top.b_rx_tready);

    u_top.report();
    finish_test();
  end

  function automatic void check_ready(string when, logic [lug_cfg_pkg::NumPlanes-1:0] a_ready,
                                      logic [lug_cfg_pkg::NumPlanes-1:0] b_ready);
    if (a_ready !== '1 || b_ready !== '1)
      fail($sformatf("%s: rx_plane_tready_o a %b b %b", when, a_ready, b_ready));
  endfunction

endmodule
