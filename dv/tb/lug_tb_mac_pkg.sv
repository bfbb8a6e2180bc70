package lug_tb_mac_pkg;

  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;

  localparam int BeatBytes = 32;

  typedef logic [8*BeatBytes-1:0] beat_data_t;
  typedef logic [BeatBytes-1:0] beat_keep_t;

  function automatic bit keep_contiguous(beat_keep_t keep);
    beat_keep_t plus_one;
    if ($isunknown(keep) || keep == '0) return 0;
    plus_one = keep + 1'b1;
    return (keep & plus_one) == '0;
  endfunction

  // transmit side of a MAC: takes frames from a plane at line rate
  class lug_tb_mac_sink;
    string name;
    lug_tb_log log;
    lug_tb_pacer pacer;
    lug_tb_busy_monitor monitor;
    bit ready = 0;
    bit check_reset_quiet = 1;
    // a frame once started runs with no idle beat while tready is high
    bit check_no_gaps = 1;
    // A slow MAC takes a beat with probability take_ppm. With hold_remaining
    // at zero or above it stops taking beats, and sets hold, once a frame
    // under way has at most that many bytes left after its accepted beats.
    int unsigned take_ppm = 1_000_000;
    int hold_remaining = -1;
    bit hold = 0;
    lug_tb_rng take_rng = new(64'd29);
    lug_tb_frame completed[$];
    longint frames = 0;
    longint beats = 0;
    longint bytes = 0;
    local byte unsigned partial[$];
    local bit stalled = 0;
    local beat_data_t held_data;
    local beat_keep_t held_keep;
    local logic held_last;

    function new(string name);
      this.name = name;
      log = new(name);
      pacer = new();
      monitor = new(name, pacer.bytes_per_cycle());
    endfunction

    function void reset(logic valid);
      if (check_reset_quiet && valid !== 1'b0) log.error("tvalid not low in reset");
      partial.delete();
      stalled = 0;
      ready   = 0;
      pacer.reset();
    endfunction

    function void cycle(longint now, logic valid, beat_data_t data, beat_keep_t keep, logic last);
      if ($isunknown(valid)) log.error("tvalid unknown");

      if (stalled) begin
        if (valid !== 1'b1) log.error("tvalid dropped before tready");
        else if (data !== held_data || keep !== held_keep || last !== held_last)
          log.error("tdata, tkeep or tlast changed while stalled");
      end

      if (check_no_gaps && valid === 1'b0 && ready && partial.size() > 0)
        log.error("idle beat inside a frame while tready is high");

      if (valid === 1'b1 && ready) accept(now, data, keep, last);

      stalled   = valid === 1'b1 && !ready;
      held_data = data;
      held_keep = keep;
      held_last = last;
      pacer.tick();
      if (hold_remaining >= 0 && remaining() > 0 && remaining() <= hold_remaining) begin
        hold = 1;
        hold_remaining = -1;
      end
      ready = pacer.ready() && !hold && (take_ppm >= 1_000_000 || take_rng.chance(take_ppm));
    endfunction

    function bit in_frame();
      return partial.size() > 0;
    endfunction

    // bytes of the frame under way not yet taken, from its IPv6 payload
    // length; -1 before that field has been taken
    function int remaining();
      if (partial.size() < Ipv6Offset + 6) return -1;
      return Ipv6Offset + Ipv6Length + int'({partial[Ipv6Offset+4], partial[Ipv6Offset+5]}) -
          partial.size();
    endfunction

    local function void accept(longint now, beat_data_t data, beat_keep_t keep, logic last);
      int count = 0;
      if (!keep_contiguous(keep)) log.error($sformatf("tkeep %h not contiguous from lane 0", keep));
      else if (last !== 1'b1 && keep != '1) log.error("partial beat before tlast");
      for (int lane = 0; lane < BeatBytes; lane++) begin
        if (keep[lane] === 1'b1) begin
          partial.push_back(data[8*lane+:8]);
          count++;
        end
      end
      beats++;
      bytes += count;
      pacer.charge(count);
      monitor.add_beat(
          count, partial.size() <= BthOffset || partial[BthOffset] inside {OpWrite, OpWriteImm});
      if (partial.size() > MaxFrameLength) begin
        log.error($sformatf("frame longer than %0d bytes", MaxFrameLength));
        partial.delete();
      end
      if (last === 1'b1) finish_frame(now);
    endfunction

    local function void finish_frame(longint now);
      lug_tb_frame frame = new(partial.size());
      foreach (partial[index]) frame.data[index] = partial[index];
      partial.delete();
      frame.ingress_cycle = now;
      pacer.end_frame(frame.length());
      monitor.end_frame(frame.length(), frame.is_data());
      frames++;
      completed.push_back(frame);
    endfunction
  endclass

  // receive side of a MAC: sends frames into a plane at line rate
  class lug_tb_mac_source;
    string name;
    lug_tb_log log;
    lug_tb_pacer pacer;
    lug_tb_busy_monitor monitor;
    bit expect_always_ready = 1;
    bit check_reset_quiet = 1;
    int ready_grace = 64;
    bit valid = 0;
    beat_data_t data = '0;
    beat_keep_t keep = '0;
    bit last = 0;
    bit user = 0;
    lug_tb_frame pending[$];
    lug_tb_frame sent[$];
    bit keep_sent = 0;
    longint frames = 0;
    longint beats = 0;
    longint flushed = 0;
    local lug_tb_frame current;
    local int offset = 0;
    local bit ready_seen = 0;
    local int cycles_out_of_reset = 0;
    local bit ready_low_reported = 0;

    function new(string name);
      this.name = name;
      log = new(name);
      pacer = new();
      monitor = new(name, pacer.bytes_per_cycle());
    endfunction

    function void push(lug_tb_frame frame);
      if (frame.length() == 0) log.error("empty frame queued");
      else pending.push_back(frame);
    endfunction

    function int backlog();
      return pending.size() + (current != null);
    endfunction

    function bit idle();
      return current == null && pending.size() == 0;
    endfunction

    // the frame on the wire and every queued frame are lost, as in a MAC
    // whose receiver is in reset
    function void reset(logic ready);
      if (check_reset_quiet && ready !== 1'b0) log.error("tready not low in reset");
      flushed += pending.size() + (current != null);
      pending.delete();
      current = null;
      offset = 0;
      valid = 0;
      last = 0;
      user = 0;
      ready_seen = 0;
      cycles_out_of_reset = 0;
      ready_low_reported = 0;
      pacer.reset();
    endfunction

    function void cycle(longint now, logic ready);
      bit accepted = valid && ready === 1'b1;

      if (ready === 1'b1) ready_seen = 1;
      else if (expect_always_ready && ready_seen && !ready_low_reported) begin
        log.error($sformatf("tready low out of reset at cycle %0d", now));
        ready_low_reported = 1;
      end
      if (expect_always_ready && !ready_seen) begin
        cycles_out_of_reset++;
        if (cycles_out_of_reset == ready_grace)
          log.error($sformatf("tready still low %0d cycles after reset", ready_grace));
      end

      if (accepted) begin
        int count = $countones(keep);
        beats++;
        pacer.charge(count);
        monitor.add_beat(count, current.is_data());
        offset += count;
        if (last) begin
          pacer.end_frame(current.length());
          monitor.end_frame(current.length(), current.is_data());
          frames++;
          if (keep_sent) sent.push_back(current);
          current = null;
          offset  = 0;
        end
      end
      pacer.tick();

      if (valid && !accepted) return;
      valid = 0;
      last  = 0;
      user  = 0;
      if (expect_always_ready && !ready_seen) return;
      if (!pacer.ready()) return;
      if (current == null) begin
        if (pending.size() == 0) return;
        current = pending.pop_front();
        offset  = 0;
      end
      load_beat();
    endfunction

    local function void load_beat();
      int remaining = current.length() - offset;
      int count = remaining < BeatBytes ? remaining : BeatBytes;
      data = '0;
      keep = '0;
      for (int lane = 0; lane < count; lane++) begin
        data[8*lane+:8] = current.data[offset+lane];
        keep[lane] = 1'b1;
      end
      valid = 1;
      last  = remaining <= BeatBytes;
      user  = last && current.bad;
    endfunction
  endclass

endpackage
