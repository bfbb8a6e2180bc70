module tb_lug_crc32;

  localparam int Watchdog = 40000;
  localparam int RandomFrames = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic run = 1'b0;
  string vectors;
  int frames[3];
  bit finished[3];
  int errors[3];

  always #5 clk = ~clk;

  // a falling edge starts the asynchronous reset
  initial #1 rst_n = 1'b0;

  tb_crc32_harness #(
      .Bytes(32),
      .ExpectLatency(6)
  ) u_crc32 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .vectors_i(vectors),
      .random_frames_i(RandomFrames),
      .frames_o(frames[0]),
      .finished_o(finished[0]),
      .errors_o(errors[0])
  );
  tb_crc32_harness #(
      .Bytes(64),
      .ExpectLatency(6)
  ) u_crc64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .vectors_i(vectors),
      .random_frames_i(RandomFrames),
      .frames_o(frames[1]),
      .finished_o(finished[1]),
      .errors_o(errors[1])
  );
  tb_crc32_harness #(
      .Bytes(128),
      .ExpectLatency(7)
  ) u_crc128 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .run_i(run),
      .vectors_i(vectors),
      .random_frames_i(RandomFrames),
      .frames_o(frames[2]),
      .finished_o(finished[2]),
      .errors_o(errors[2])
  );

  initial begin
    repeat (Watchdog) @(posedge clk);
    $error("watchdog: no end after %0d cycles", Watchdog);
    $finish;
  end

  initial begin
    int total_errors;
    int total_frames;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      vectors = "dv/tests/cases/crc32_vectors.txt";
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    run   = 1'b1;

    // reset in mid-frame, the frames in flight are dropped
    repeat (400) @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    wait (finished[0] && finished[1] && finished[2]);
    repeat (4) @(posedge clk);

    total_errors = 0;
    total_frames = 0;
    for (int i = 0; i < 3; i++) begin
      total_errors += errors[i];
      total_frames += frames[i];
    end
    $display("%0d frames checked, %0d errors", total_frames, total_errors);
    if (total_errors == 0 && total_frames > 3 * RandomFrames) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
