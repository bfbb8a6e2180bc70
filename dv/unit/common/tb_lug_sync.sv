module tb_lug_sync;

  localparam int Cycles = 2000;
  localparam int Watchdog = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic rst_sync_n;
  logic [7:0] d = '0;
  logic [7:0] q2;
  logic [7:0] q3;
  logic [7:0] history[$];
  int errors = 0;
  int resets = 0;

  always #5 clk = ~clk;

  // a falling edge starts the asynchronous reset
  initial #1 rst_n = 1'b0;

  lug_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  lug_sync #(
      .Width(8)
  ) u_sync2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q2)
  );

  lug_sync #(
      .Width     (8),
      .Stages    (3),
      .ResetValue(8'hA5)
  ) u_sync3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q3)
  );

  initial begin
    repeat (Watchdog) @(posedge clk);
    $error("watchdog: no end after %0d cycles", Watchdog);
    $finish;
  end

  // data and its delayed copies
  always @(posedge clk) begin
    d <= 8'($urandom());
    history.push_front(d);
    if (history.size() > 4) begin
      void'(history.pop_back());
    end
  end

  task automatic check(bit condition, string what);
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // one reset: assertion is immediate, release takes two edges
  task automatic pulse_reset();
    @(posedge clk);
    #3 rst_n = 1'b0;
    #1;
    check(rst_sync_n === 1'b0, "synchronized reset did not assert at once");
    check(q2 === 8'h00 && q3 === 8'hA5, "reset values");
    repeat (2) @(posedge clk);
    #3 rst_n = 1'b1;
    @(posedge clk);
    #1;
    check(rst_sync_n === 1'b0, "synchronized reset released after one edge");
    @(posedge clk);
    #1;
    check(rst_sync_n === 1'b1, "synchronized reset not released after two edges");
    resets++;
  endtask

  initial begin
    int compared;
    compared = 0;
    repeat (2) @(posedge clk);
    #3 rst_n = 1'b1;
    repeat (3) @(posedge clk);
    for (int round = 0; round < 8; round++) begin
      repeat ($urandom_range(
          Cycles / 8, 10
      )) begin
        @(posedge clk);
        #1;
        if (history.size() == 4) begin
          check(q2 === history[1], $sformatf("two stages gave %h, expected %h", q2, history[1]));
          check(q3 === history[2], $sformatf("three stages gave %h, expected %h", q3, history[2]));
          compared++;
        end
      end
      pulse_reset();
      history.delete();
    end
    $display("%0d samples and %0d resets checked, %0d errors", compared, resets, errors);
    if (errors == 0 && compared > Cycles / 4) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
