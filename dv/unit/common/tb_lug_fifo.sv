module tb_lug_fifo;

  localparam int Cycles = 8000;
  localparam int FullRateCycles = 300;
  localparam int Watchdog = 30000;
  localparam int Count = 13;
  localparam int Kind[Count] = '{0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 2};
  localparam int Depth[Count] = '{1, 2, 3, 5, 8, 16, 4, 16, 64, 1024, 600, 64, 2};

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic run = 1'b0;
  logic full_rate = 1'b0;
  int pops[Count];
  int full_rate_pops[Count];
  int errors[Count];

  always #5 clk = ~clk;

  // a falling edge starts the asynchronous reset
  initial #1 rst_n = 1'b0;

  tb_stream_harness #(
      .Kind (0),
      .Depth(1),
      .Width(8)
  ) u_fifo1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[0]),
      .full_rate_pops_o(full_rate_pops[0]),
      .errors_o(errors[0])
  );
  tb_stream_harness #(
      .Kind (0),
      .Depth(2),
      .Width(8)
  ) u_fifo2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[1]),
      .full_rate_pops_o(full_rate_pops[1]),
      .errors_o(errors[1])
  );
  tb_stream_harness #(
      .Kind (0),
      .Depth(3),
      .Width(33)
  ) u_fifo3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[2]),
      .full_rate_pops_o(full_rate_pops[2]),
      .errors_o(errors[2])
  );
  tb_stream_harness #(
      .Kind (0),
      .Depth(5),
      .Width(16)
  ) u_fifo5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[3]),
      .full_rate_pops_o(full_rate_pops[3]),
      .errors_o(errors[3])
  );
  tb_stream_harness #(
      .Kind (0),
      .Depth(8),
      .Width(64)
  ) u_fifo8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[4]),
      .full_rate_pops_o(full_rate_pops[4]),
      .errors_o(errors[4])
  );
  tb_stream_harness #(
      .Kind (0),
      .Depth(16),
      .Width(20)
  ) u_fifo16 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[5]),
      .full_rate_pops_o(full_rate_pops[5]),
      .errors_o(errors[5])
  );
  tb_stream_harness #(
      .Kind (1),
      .Depth(4),
      .Width(16)
  ) u_ram4 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[6]),
      .full_rate_pops_o(full_rate_pops[6]),
      .errors_o(errors[6])
  );
  tb_stream_harness #(
      .Kind (1),
      .Depth(16),
      .Width(32)
  ) u_ram16 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[7]),
      .full_rate_pops_o(full_rate_pops[7]),
      .errors_o(errors[7])
  );
  tb_stream_harness #(
      .Kind (1),
      .Depth(64),
      .Width(100)
  ) u_ram64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[8]),
      .full_rate_pops_o(full_rate_pops[8]),
      .errors_o(errors[8])
  );
  tb_stream_harness #(
      .Kind (1),
      .Depth(1024),
      .Width(40)
  ) u_ram1024 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[9]),
      .full_rate_pops_o(full_rate_pops[9]),
      .errors_o(errors[9])
  );
  tb_stream_harness #(
      .Kind (1),
      .Depth(600),
      .Width(8)
  ) u_ram600 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[10]),
      .full_rate_pops_o(full_rate_pops[10]),
      .errors_o(errors[10])
  );
  tb_stream_harness #(
      .Kind(1),
      .Depth(64),
      .Width(8),
      .ForceMacros(1'b1)
  ) u_ram_forced (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[11]),
      .full_rate_pops_o(full_rate_pops[11]),
      .errors_o(errors[11])
  );
  tb_stream_harness #(
      .Kind (2),
      .Depth(2),
      .Width(24)
  ) u_skid (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .full_rate_i(full_rate),
      .pops_o(pops[12]),
      .full_rate_pops_o(full_rate_pops[12]),
      .errors_o(errors[12])
  );

  initial begin
    repeat (Watchdog) @(posedge clk);
    $error("watchdog: no end after %0d cycles", Watchdog);
    $finish;
  end

  initial begin
    int total_errors;
    int total_pops;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    run   = 1'b1;
    repeat (Cycles / 2) @(posedge clk);

    // reset in mid-traffic, traffic again in the first cycle after it
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);

    // full rate: one word per cycle after a short fill
    full_rate = 1'b1;
    repeat (FullRateCycles) @(posedge clk);
    full_rate = 1'b0;
    run = 1'b0;
    repeat (20) @(posedge clk);

    total_errors = 0;
    total_pops   = 0;
    for (int i = 0; i < Count; i++) begin
      int floor_pops;
      total_errors += errors[i];
      total_pops += pops[i];
      floor_pops = (Depth[i] == 1 && Kind[i] == 0) ? FullRateCycles / 2 - 4 : FullRateCycles - 8;
      if (full_rate_pops[i] < floor_pops) begin
        $error("buffer %0d: %0d pops in %0d full-rate cycles, %0d expected", i, full_rate_pops[i],
               FullRateCycles, floor_pops);
        total_errors++;
      end
      if (pops[i] < Cycles / 8) begin
        $error("buffer %0d made only %0d pops", i, pops[i]);
        total_errors++;
      end
    end
    $display("%0d words checked, %0d errors", total_pops, total_errors);
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
