package lug_tb_pkg;

  // test status
  int unsigned error_count = 0;

  function automatic void fail(string message);
    error_count++;
    $error("%s", message);
  endfunction

  task automatic finish_test();
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  endtask

  function automatic longint plusarg_int(string name, longint default_value);
    longint value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic string plusarg_string(string name, string default_value);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return default_value;
  endfunction

  // negative self-tests clear fatal to count an expected violation
  class lug_tb_log;
    string name;
    bit fatal = 1;
    int unsigned count = 0;
    string last_message = "";

    function new(string name);
      this.name = name;
    endfunction

    function void error(string message);
      count++;
      last_message = message;
      if (fatal) fail($sformatf("%s: %s", name, message));
      else $display("%s: counted violation: %s", name, message);
    endfunction
  endclass

  // splitmix64, so every model draws the same sequence in every simulator
  class lug_tb_rng;
    local bit [63:0] state;

    function new(bit [63:0] seed = 64'd1);
      set_seed(seed);
    endfunction

    function void set_seed(bit [63:0] seed);
      state = seed;
    endfunction

    function bit [63:0] next();
      bit [63:0] z;
      state += 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned bound);
      bit [63:0] value;
      if (bound == 0) return 0;
      value = next();
      return int'(value % 64'(bound));
    endfunction

    function int unsigned between(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    // probability in parts per million
    function bit chance(int unsigned ppm);
      if (ppm >= 1_000_000) return 1'b1;
      if (ppm == 0) return 1'b0;
      return below(1_000_000) < ppm;
    endfunction
  endclass

  // wire accounting per frame
  localparam int WireOverhead = 24;
  localparam int MinFrameLength = 60;
  localparam int LineRateMbps = 100_000;
  localparam int ClockKhz = 425_000;

  function automatic int wire_bytes(int frame_length);
    return (frame_length < MinFrameLength ? MinFrameLength : frame_length) + WireOverhead;
  endfunction

  // credits count 1/(8 * clock kHz) of a byte, so the 29.41 bytes a cycle of
  // a 100 Gb/s plane at 425 MHz add up exactly in integers
  class lug_tb_pacer;
    longint gain;
    longint cost_per_byte;
    longint credit;
    bit enabled = 1;

    function new(int line_mbps = LineRateMbps, int clock_khz = ClockKhz);
      gain = longint'(line_mbps) * 1000;
      cost_per_byte = 8 * longint'(clock_khz);
      credit = gain;
    endfunction

    function void reset();
      credit = gain;
    endfunction

    function void charge(int bytes);
      credit -= longint'(bytes) * cost_per_byte;
    endfunction

    function void end_frame(int frame_length);
      charge(wire_bytes(frame_length) - frame_length);
    endfunction

    function void tick();
      credit += gain;
      if (credit > gain) credit = gain;
    endfunction

    function bit ready();
      return !enabled || credit > 0;
    endfunction

    function real bytes_per_cycle();
      return real'(gain) / real'(cost_per_byte);
    endfunction
  endclass

  // Busy time of one plane. Bytes count as their beats pass, so a frame that
  // straddles the window counts only its share, and the wire overhead counts
  // at the frame's last beat.
  class lug_tb_busy_monitor;
    string name;
    bit active = 0;
    longint start_cycle = 0;
    longint stop_cycle = 0;
    longint data_frames = 0;
    longint control_frames = 0;
    longint data_wire_bytes = 0;
    longint control_wire_bytes = 0;
    longint frame_bytes = 0;
    bit frame_is_data = 0;
    real capacity_per_cycle;

    function new(string name, real capacity_per_cycle);
      this.name = name;
      this.capacity_per_cycle = capacity_per_cycle;
    endfunction

    function void start(longint now);
      active = 1;
      start_cycle = now;
      stop_cycle = now;
      data_frames = 0;
      control_frames = 0;
      data_wire_bytes = 0;
      control_wire_bytes = 0;
      frame_bytes = 0;
    endfunction

    function void stop(longint now);
      if (active) begin
        stop_cycle = now;
        add_bytes(frame_bytes, frame_is_data);
        frame_bytes = 0;
      end
      active = 0;
    endfunction

    // is_data is the kind as far as the frame's bytes so far show it
    function void add_beat(int bytes, bit is_data);
      if (!active) return;
      frame_bytes += longint'(bytes);
      frame_is_data = is_data;
    endfunction

    function void end_frame(int frame_length, bit is_data);
      if (!active) return;
      add_bytes(frame_bytes + longint'(wire_bytes(frame_length)) - longint'(frame_length), is_data);
      frame_bytes = 0;
      if (is_data) data_frames++;
      else control_frames++;
    endfunction

    local function void add_bytes(longint bytes, bit is_data);
      if (is_data) data_wire_bytes += bytes;
      else control_wire_bytes += bytes;
    endfunction

    function longint cycles(longint now);
      return (active ? now : stop_cycle) - start_cycle;
    endfunction

    function real busy_fraction(longint now);
      longint span = cycles(now);
      if (span <= 0) return 0.0;
      return real'(data_wire_bytes + control_wire_bytes) / (real'(span) * capacity_per_cycle);
    endfunction

    function real data_share(longint now);
      longint span = cycles(now);
      if (span <= 0) return 0.0;
      return real'(data_wire_bytes) / (real'(span) * capacity_per_cycle);
    endfunction

    function string report(longint now);
      return $sformatf(
          "%s busy %.4f data %.4f control %.4f frames %0d (data %0d control %0d) over %0d cycles",
          name,
          busy_fraction(
              now
          ),
          data_share(
              now
          ),
          busy_fraction(
              now
          ) - data_share(
              now
          ),
          data_frames + control_frames,
          data_frames,
          control_frames,
          cycles(
              now
          )
      );
    endfunction
  endclass

endpackage
