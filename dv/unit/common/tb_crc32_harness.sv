module tb_crc32_harness #(
    parameter int unsigned Bytes         = 128,
    parameter int unsigned ExpectLatency = 7
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  run_i,
    input  var string vectors_i,
    input  int    random_frames_i,
    output int    frames_o,
    output bit    finished_o,
    output int    errors_o
);

  localparam int unsigned BytesW = $clog2(Bytes + 1);
  localparam int unsigned MaxLength = 4200;

  typedef byte unsigned frame_t[$];

  typedef struct {
    longint      due;
    logic [31:0] crc;
  } expect_t;

  logic valid;
  logic sop;
  logic eop;
  logic [Bytes*8-1:0] data;
  logic [BytesW-1:0] bytes;
  logic done;
  logic [31:0] crc;

  lug_crc32 #(
      .Bytes(Bytes)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid),
      .sop_i  (sop),
      .eop_i  (eop),
      .data_i (data),
      .bytes_i(bytes),
      .done_o (done),
      .crc_o  (crc)
  );

  // bit-serial reference, one data bit per step
  function automatic logic [31:0] serial_crc(frame_t frame);
    logic [31:0] state;
    logic feedback;
    state = '1;
    foreach (frame[i]) begin
      for (int b = 0; b < 8; b++) begin
        feedback = state[0] ^ frame[i][b];
        state = state >> 1;
        if (feedback) begin
          state ^= 32'hEDB8_8320;
        end
      end
    end
    return ~state;
  endfunction

  frame_t pending[$];
  logic [31:0] pending_crc[$];
  frame_t frame;
  logic [31:0] frame_crc;
  int offset;
  bit sending;
  expect_t expected[$];
  longint cycle;

  // zlib vectors first, each also checked against the serial reference
  task automatic load_vectors(string path);
    int fd;
    int length;
    int value;
    logic [31:0] zlib_crc;
    string line;
    frame_t bytes_read;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("%m: cannot open %s", path);
      errors_o++;
      return;
    end
    void'($fgets(line, fd));
    while ($fscanf(
        fd, "%d %h", length, zlib_crc
    ) == 2) begin
      bytes_read = {};
      for (int i = 0; i < length; i++) begin
        void'($fscanf(fd, "%h", value));
        bytes_read.push_back(byte'(value));
      end
      if (serial_crc(bytes_read) !== zlib_crc) begin
        $error("%m: serial reference %h, zlib %h, length %0d", serial_crc(bytes_read), zlib_crc,
               length);
        errors_o++;
      end
      pending.push_back(bytes_read);
      pending_crc.push_back(zlib_crc);
    end
    $fclose(fd);
    if (pending.size() == 0) begin
      $error("%m: no vectors in %s", path);
      errors_o++;
    end
  endtask

  task automatic add_random_frames(int count);
    frame_t bytes_made;
    int length;
    for (int n = 0; n < count; n++) begin
      case ($urandom_range(
          3
      ))
        0: length = $urandom_range(2 * Bytes, 1);
        1: length = $urandom_range(MaxLength, MaxLength - 2 * Bytes);
        default: length = $urandom_range(MaxLength, 1);
      endcase
      bytes_made = {};
      for (int i = 0; i < length; i++) begin
        bytes_made.push_back(byte'($urandom()));
      end
      pending.push_back(bytes_made);
      pending_crc.push_back(serial_crc(bytes_made));
    end
  endtask

  initial begin
    frames_o   = 0;
    errors_o   = 0;
    finished_o = 1'b0;
    if (dut.Latency != ExpectLatency) begin
      $error("%m: latency %0d, documented %0d", dut.Latency, ExpectLatency);
      errors_o++;
    end
    wait (run_i);
    load_vectors(vectors_i);
    add_random_frames(random_frames_i);
  end

  // driver: lanes past bytes carry garbage
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid   <= 1'b0;
      sop     <= 1'b0;
      eop     <= 1'b0;
      data    <= '0;
      bytes   <= '0;
      sending <= 1'b0;
      offset  <= 0;
    end else begin
      logic start;
      int   count;
      valid <= 1'b0;
      start = !sending && run_i && pending.size() != 0 && $urandom_range(2) != 0;
      if (start) begin
        frame     = pending.pop_front();
        frame_crc = pending_crc.pop_front();
        offset    = 0;
      end
      if (sending || start) begin
        count = frame.size() - offset;
        if (count > Bytes) begin
          count = Bytes;
        end
        for (int lane = 0; lane < Bytes; lane++) begin
          data[lane*8+:8] <= (lane < count) ? frame[offset+lane] : 8'($urandom());
        end
        valid <= 1'b1;
        sop   <= start;
        eop   <= offset + count == frame.size();
        bytes <= BytesW'(count);
        if (offset + count == frame.size()) begin
          expected.push_back('{due: cycle + 1 + longint'(ExpectLatency), crc: frame_crc});
          sending <= 1'b0;
          frames_o++;
        end else begin
          sending <= 1'b1;
        end
        offset <= offset + count;
      end
    end
  end

  // checker
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (done) begin
        if (expected.size() == 0 || expected[0].due != cycle) begin
          $error("%m: done without a frame due at cycle %0d", cycle);
          errors_o++;
        end else begin
          if (crc !== expected[0].crc) begin
            $error("%m: crc %h, expected %h", crc, expected[0].crc);
            errors_o++;
          end
          void'(expected.pop_front());
        end
      end else if (expected.size() != 0 && expected[0].due <= cycle) begin
        $error("%m: no done at cycle %0d", cycle);
        errors_o++;
        void'(expected.pop_front());
      end
      finished_o <= run_i && pending.size() == 0 && !sending && expected.size() == 0;
    end
  end

endmodule
