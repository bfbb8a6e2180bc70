module tb_lug_arb;

  localparam int Cycles = 6000;
  localparam int Watchdog = 20000;
  localparam int Count = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic run = 1'b0;
  int grants[Count];
  int errors[Count];

  always #5 clk = ~clk;

  // a falling edge starts the asynchronous reset
  initial #1 rst_n = 1'b0;

  tb_arb_harness #(
      .N(1)
  ) u_arb1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .grants_o(grants[0]),
      .errors_o(errors[0])
  );
  tb_arb_harness #(
      .N(2)
  ) u_arb2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .grants_o(grants[1]),
      .errors_o(errors[1])
  );
  tb_arb_harness #(
      .N(3)
  ) u_arb3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .grants_o(grants[2]),
      .errors_o(errors[2])
  );
  tb_arb_harness #(
      .N(8)
  ) u_arb8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .grants_o(grants[3]),
      .errors_o(errors[3])
  );
  tb_arb_harness #(
      .N(13)
  ) u_arb13 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .grants_o(grants[4]),
      .errors_o(errors[4])
  );
  tb_arb_harness #(
      .N(64)
  ) u_arb64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .grants_o(grants[5]),
      .errors_o(errors[5])
  );

  initial begin
    repeat (Watchdog) @(posedge clk);
    $error("watchdog: no end after %0d cycles", Watchdog);
    $finish;
  end

  initial begin
    int total_errors;
    int total_grants;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    run   = 1'b1;
    repeat (Cycles / 2) @(posedge clk);

    // reset in mid-traffic, requests again in the first cycle after it
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    run = 1'b0;
    repeat (2) @(posedge clk);

    total_errors = 0;
    total_grants = 0;
    for (int i = 0; i < Count; i++) begin
      total_errors += errors[i];
      total_grants += grants[i];
      if (grants[i] < Cycles / 4) begin
        $error("arbiter %0d gave only %0d grants", i, grants[i]);
        total_errors++;
      end
    end
    $display("%0d grants checked, %0d errors", total_grants, total_errors);
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
