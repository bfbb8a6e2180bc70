module tb_lug_ram;

  localparam int Cycles = 6000;
  localparam int Watchdog = 20000;
  localparam int SpCount = 12;
  localparam int DualCount = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic run = 1'b0;
  int sp_reads[SpCount];
  int sp_errors[SpCount];
  int dual_reads[DualCount];
  int dual_errors[DualCount];

  always #5 clk = ~clk;

  // a falling edge starts the asynchronous reset
  initial #1 rst_n = 1'b0;

  // single port: every macro shape, flops, and forced choices
  tb_ram_sp_harness #(
      .Depth(192),
      .Width(200),
      .ExpectMacro(0)
  ) u_sp0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[0]),
      .errors_o(sp_errors[0])
  );
  tb_ram_sp_harness #(
      .Depth(64),
      .Width(512),
      .ExpectMacro(1)
  ) u_sp1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[1]),
      .errors_o(sp_errors[1])
  );
  tb_ram_sp_harness #(
      .Depth(3000),
      .Width(39),
      .ExpectMacro(2)
  ) u_sp2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[2]),
      .errors_o(sp_errors[2])
  );
  tb_ram_sp_harness #(
      .Depth(192),
      .Width(70),
      .ExpectMacro(3)
  ) u_sp3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[3]),
      .errors_o(sp_errors[3])
  );
  tb_ram_sp_harness #(
      .Depth(300),
      .Width(34),
      .ExpectMacro(4)
  ) u_sp4 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[4]),
      .errors_o(sp_errors[4])
  );
  tb_ram_sp_harness #(
      .Depth(96),
      .Width(100),
      .ExpectMacro(5)
  ) u_sp5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[5]),
      .errors_o(sp_errors[5])
  );
  tb_ram_sp_harness #(
      .Depth(300),
      .Width(20),
      .ExpectMacro(6)
  ) u_sp6 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[6]),
      .errors_o(sp_errors[6])
  );
  tb_ram_sp_harness #(
      .Depth(64),
      .Width(70),
      .ExpectMacro(7)
  ) u_sp7 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[7]),
      .errors_o(sp_errors[7])
  );
  tb_ram_sp_harness #(
      .Depth(64),
      .Width(300),
      .ExpectMacro(8)
  ) u_sp8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[8]),
      .errors_o(sp_errors[8])
  );
  tb_ram_sp_harness #(
      .Depth(100),
      .Width(40)
  ) u_sp9 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[9]),
      .errors_o(sp_errors[9])
  );
  tb_ram_sp_harness #(
      .Depth(1),
      .Width(8)
  ) u_sp10 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[10]),
      .errors_o(sp_errors[10])
  );
  tb_ram_sp_harness #(
      .Depth(40),
      .Width(16),
      .ForceMacros(1'b1),
      .ExpectMacro(6)
  ) u_sp11 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(sp_reads[11]),
      .errors_o(sp_errors[11])
  );

  // one read one write: register files, flops and both banked forms
  tb_ram_1r1w_harness #(
      .Depth(96),
      .Width(70),
      .ExpectMacro(0)
  ) u_dual0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(dual_reads[0]),
      .errors_o(dual_errors[0])
  );
  tb_ram_1r1w_harness #(
      .Depth(64),
      .Width(100),
      .ExpectMacro(1)
  ) u_dual1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(dual_reads[1]),
      .errors_o(dual_errors[1])
  );
  tb_ram_1r1w_harness #(
      .Depth(32),
      .Width(200),
      .ExpectMacro(2)
  ) u_dual2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(dual_reads[2]),
      .errors_o(dual_errors[2])
  );
  tb_ram_1r1w_harness #(
      .Depth(200),
      .Width(64),
      .ExpectMacro(0)
  ) u_dual3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(dual_reads[3]),
      .errors_o(dual_errors[3])
  );
  tb_ram_1r1w_harness #(
      .Depth(50),
      .Width(33)
  ) u_dual4 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(dual_reads[4]),
      .errors_o(dual_errors[4])
  );
  tb_ram_1r1w_harness #(
      .Depth(1024),
      .Width(40),
      .ExpectBanks(1'b1)
  ) u_dual5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(dual_reads[5]),
      .errors_o(dual_errors[5])
  );
  tb_ram_1r1w_harness #(
      .Depth(600),
      .Width(8),
      .ExpectBanks(1'b1)
  ) u_dual6 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(dual_reads[6]),
      .errors_o(dual_errors[6])
  );
  tb_ram_1r1w_harness #(
      .Depth(2),
      .Width(5)
  ) u_dual7 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(dual_reads[7]),
      .errors_o(dual_errors[7])
  );
  tb_ram_1r1w_harness #(
      .Depth(1024),
      .Width(40),
      .ExpectBanks(1'b1),
      .RingOrder(1'b0)
  ) u_dual8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .reads_o(dual_reads[8]),
      .errors_o(dual_errors[8])
  );

  // watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $error("watchdog: no end after %0d cycles", Watchdog);
    $finish;
  end

  initial begin
    int total_errors;
    int total_reads;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    run   = 1'b1;
    repeat (Cycles / 2) @(posedge clk);

    // reset in mid-traffic, traffic again in the first cycle after it
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);

    total_errors = 0;
    total_reads  = 0;
    for (int i = 0; i < SpCount; i++) begin
      total_errors += sp_errors[i];
      total_reads += sp_reads[i];
      if (sp_reads[i] < Cycles / 4) begin
        $error("single port %0d made only %0d reads", i, sp_reads[i]);
        total_errors++;
      end
    end
    for (int i = 0; i < DualCount; i++) begin
      total_errors += dual_errors[i];
      total_reads += dual_reads[i];
      if (dual_reads[i] < Cycles / 4) begin
        $error("dual port %0d made only %0d reads", i, dual_reads[i]);
        total_errors++;
      end
    end
    $display("%0d reads checked, %0d errors", total_reads, total_errors);
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
