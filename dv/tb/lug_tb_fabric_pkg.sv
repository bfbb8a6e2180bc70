package lug_tb_fabric_pkg;

  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;
  import lug_tb_mac_pkg::*;

  localparam int DirAToB = 0;
  localparam int DirBToA = 1;
  localparam int BothDirections = 2;
  localparam int AnyEntropy = 32'h1_0000;
  localparam int NoReorderLimit = 32'h7fff_ffff;

  // impairments of one path, probabilities in parts per million
  class lug_tb_path_cfg;
    int unsigned delay = 200;
    int unsigned jitter = 0;
    int unsigned drop_ppm = 0;
    int unsigned trim_ppm = 0;
    int unsigned ecn_ppm = 0;
    int unsigned bad_ppm = 0;
    int unsigned corrupt_ppm = 0;

    function lug_tb_path_cfg copy();
      lug_tb_path_cfg twin = new();
      twin.delay = delay;
      twin.jitter = jitter;
      twin.drop_ppm = drop_ppm;
      twin.trim_ppm = trim_ppm;
      twin.ecn_ppm = ecn_ppm;
      twin.bad_ppm = bad_ppm;
      twin.corrupt_ppm = corrupt_ppm;
      return twin;
    endfunction
  endclass

  class lug_tb_fabric_counters;
    longint frames_in = 0;
    longint data_in = 0;
    longint control_in = 0;
    longint bytes_in = 0;
    longint dropped = 0;
    longint trimmed = 0;
    longint ecn_marked = 0;
    longint bad_flagged = 0;
    longint corrupted = 0;
    longint blackholed = 0;
    longint reset_lost = 0;
    longint delivered = 0;
    longint reordered = 0;
    longint forced = 0;
    int max_overtaken = 0;

    function void add(lug_tb_fabric_counters other);
      frames_in += other.frames_in;
      data_in += other.data_in;
      control_in += other.control_in;
      bytes_in += other.bytes_in;
      dropped += other.dropped;
      trimmed += other.trimmed;
      ecn_marked += other.ecn_marked;
      bad_flagged += other.bad_flagged;
      corrupted += other.corrupted;
      blackholed += other.blackholed;
      reset_lost += other.reset_lost;
      delivered += other.delivered;
      reordered += other.reordered;
      forced += other.forced;
      if (other.max_overtaken > max_overtaken) max_overtaken = other.max_overtaken;
    endfunction

    function longint in_flight();
      return frames_in - dropped - blackholed - reset_lost - delivered;
    endfunction

    function string report(string name);
      return $sformatf(
          {
            "%s in %0d (data %0d control %0d) dropped %0d trimmed %0d ecn %0d ",
            "bad %0d corrupted %0d blackholed %0d reset lost %0d delivered %0d reordered %0d ",
            "forced %0d max overtaken %0d"
          },
          name,
          frames_in,
          data_in,
          control_in,
          dropped,
          trimmed,
          ecn_marked,
          bad_flagged,
          corrupted,
          blackholed,
          reset_lost,
          delivered,
          reordered,
          forced,
          max_overtaken
      );
    endfunction
  endclass

  // a test's own choice of frames to lose, asked before the path's impairments
  virtual class lug_tb_frame_filter;
    pure virtual function bit drop(int direction, lug_tb_frame frame);
  endclass

  // frames wait in arrival order per direction and plane and the earliest due
  // leaves first, but a frame overtaken reorder_limit times holds back every
  // later one until it is due, which bounds the reordering
  class lug_tb_fabric_model;
    int num_planes;
    lug_tb_rng rng;
    lug_tb_path_cfg default_cfg;
    bit [5:0] trimmed_dscp = 6'd8;
    int reorder_limit = NoReorderLimit;
    // as a switch does, CE goes only on ECN-capable packets
    bit mark_only_ect = 1;
    bit plane_failed[];
    lug_tb_fabric_counters counters[2][];
    lug_tb_mac_sink sinks[2][];
    lug_tb_mac_source sources[2][];
    lug_tb_frame_filter filters[$];
    local lug_tb_path_cfg path_cfg[int];
    local lug_tb_frame waiting[2][][$];
    local longint serial = 0;
    local lug_tb_frame_dump dump;

    function new(int num_planes, bit [63:0] seed);
      this.num_planes = num_planes;
      rng = new(seed);
      default_cfg = new();
      plane_failed = new[num_planes];
      for (int direction = 0; direction < 2; direction++) begin
        string sender = direction == DirAToB ? "a" : "b";
        string receiver = direction == DirAToB ? "b" : "a";
        counters[direction] = new[num_planes];
        waiting[direction] = new[num_planes];
        sinks[direction] = new[num_planes];
        sources[direction] = new[num_planes];
        for (int plane = 0; plane < num_planes; plane++) begin
          counters[direction][plane] = new();
          sinks[direction][plane] = new($sformatf("fabric %s tx plane %0d", sender, plane));
          sources[direction][plane] = new($sformatf("fabric %s rx plane %0d", receiver, plane));
        end
      end
    endfunction

    local function int key(int direction, int plane, int entropy);
      return (direction << 24) | (plane << 17) | entropy;
    endfunction

    // settings for one path, or every path of a plane with AnyEntropy
    function void set_path(int direction, int plane, int entropy, lug_tb_path_cfg cfg);
      if (direction == BothDirections) begin
        set_path(DirAToB, plane, entropy, cfg);
        set_path(DirBToA, plane, entropy, cfg);
      end else begin
        path_cfg[key(direction, plane, entropy)] = cfg.copy();
      end
    endfunction

    function void clear_paths();
      path_cfg.delete();
    endfunction

    function lug_tb_path_cfg lookup(int direction, int plane, int entropy);
      int exact = key(direction, plane, entropy);
      int any = key(direction, plane, AnyEntropy);
      if (path_cfg.exists(exact)) return path_cfg[exact];
      if (path_cfg.exists(any)) return path_cfg[any];
      return default_cfg;
    endfunction

    function void ingress(int direction, int plane, lug_tb_frame frame, longint now);
      lug_tb_fabric_counters count = counters[direction][plane];
      lug_tb_path_cfg cfg = lookup(direction, plane, int'(frame.entropy()));

      count.frames_in++;
      count.bytes_in += frame.length();
      if (frame.is_data()) count.data_in++;
      else count.control_in++;
      frame.plane = plane;
      frame.direction = direction;
      frame.serial = serial++;
      frame.ingress_cycle = now;

      if (plane_failed[plane]) begin
        count.blackholed++;
        return;
      end
      foreach (filters[index])
      if (filters[index].drop(direction, frame)) begin
        count.dropped++;
        return;
      end
      if (rng.chance(cfg.drop_ppm)) begin
        count.dropped++;
        return;
      end
      if (frame.can_trim() && rng.chance(cfg.trim_ppm)) begin
        frame.trim(trimmed_dscp);
        count.trimmed++;
      end
      if ((!mark_only_ect || frame.ecn() != 2'b00) && rng.chance(cfg.ecn_ppm)) begin
        frame.set_ecn(EcnCe);
        frame.ecn_marked = 1;
        count.ecn_marked++;
      end
      if (frame.length() > RequestOffset && rng.chance(cfg.corrupt_ppm)) begin
        int index = rng.between(RequestOffset, frame.length() - 1);
        frame.data[index] = frame.data[index] ^ 8'(rng.between(1, 255));
        frame.corrupted   = 1;
        count.corrupted++;
      end
      if (rng.chance(cfg.bad_ppm)) begin
        frame.bad = 1;
        count.bad_flagged++;
      end
      frame.release_cycle = now + cfg.delay + rng.below(cfg.jitter + 1);
      frame.overtaken = 0;
      waiting[direction][plane].push_back(frame);
    endfunction

    // next frame due on a plane, or null
    function lug_tb_frame egress(int direction, int plane, longint now, bit receiver_in_reset);
      lug_tb_fabric_counters count = counters[direction][plane];
      int chosen = -1;
      lug_tb_frame frame;

      if (waiting[direction][plane].size() == 0) return null;
      if (waiting[direction][plane][0].overtaken >= reorder_limit) begin
        if (waiting[direction][plane][0].release_cycle <= now) chosen = 0;
        if (chosen == 0) count.forced++;
      end else begin
        for (int index = 0; index < waiting[direction][plane].size(); index++) begin
          lug_tb_frame candidate = waiting[direction][plane][index];
          if (candidate.release_cycle <= now &&
              (chosen < 0 || candidate.release_cycle < waiting[direction][plane][chosen].release_cycle))
            chosen = index;
        end
      end
      if (chosen < 0) return null;

      frame = waiting[direction][plane][chosen];
      waiting[direction][plane].delete(chosen);
      if (chosen > 0) count.reordered++;
      for (int index = 0; index < chosen; index++) waiting[direction][plane][index].overtaken++;
      if (frame.overtaken > count.max_overtaken) count.max_overtaken = frame.overtaken;

      if (plane_failed[plane]) begin
        count.blackholed++;
        return null;
      end
      if (receiver_in_reset) begin
        count.reset_lost++;
        return null;
      end
      count.delivered++;
      return frame;
    endfunction

    function void set_dump(lug_tb_frame_dump frame_dump);
      dump = frame_dump;
    endfunction

    function void close_dump();
      if (dump != null) dump.close();
    endfunction

    // one clock edge of the sending side of a plane
    function void step_sink(int direction, int plane, longint now, bit sender_in_reset, logic valid,
                            beat_data_t data, beat_keep_t keep, logic last);
      lug_tb_mac_sink sink = sinks[direction][plane];
      if (sender_in_reset) begin
        sink.reset(valid);
        return;
      end
      sink.cycle(now, valid, data, keep, last);
      while (sink.completed.size() > 0) begin
        lug_tb_frame frame = sink.completed.pop_front();
        if (dump != null) dump.record(now, direction == DirAToB ? "a" : "b", "tx", plane, frame);
        ingress(direction, plane, frame, now);
      end
    endfunction

    // one clock edge of the receiving side of a plane
    function void step_source(int direction, int plane, longint now, bit receiver_in_reset,
                              logic ready);
      lug_tb_mac_source source = sources[direction][plane];
      lug_tb_frame frame;
      if (receiver_in_reset) begin
        longint previous = source.flushed;
        source.reset(ready);
        counters[direction][plane].reset_lost += source.flushed - previous;
        counters[direction][plane].delivered -= source.flushed - previous;
        void'(egress(direction, plane, now, 1'b1));
        return;
      end
      if (source.backlog() == 0) begin
        frame = egress(direction, plane, now, 1'b0);
        if (frame != null) begin
          if (dump != null) dump.record(now, direction == DirAToB ? "b" : "a", "rx", plane, frame);
          source.push(frame);
        end
      end
      source.cycle(now, ready);
    endfunction

    function int waiting_frames();
      int total = 0;
      for (int direction = 0; direction < 2; direction++)
      for (int plane = 0; plane < num_planes; plane++) total += waiting[direction][plane].size();
      return total;
    endfunction

    function lug_tb_fabric_counters total(int direction);
      lug_tb_fabric_counters sum = new();
      for (int plane = 0; plane < num_planes; plane++) sum.add(counters[direction][plane]);
      return sum;
    endfunction

    function void report();
      for (int direction = 0; direction < 2; direction++)
      for (int plane = 0; plane < num_planes; plane++)
      $display(
          "%s",
          counters[direction][plane].report(
              $sformatf("fabric %s plane %0d", direction == DirAToB ? "a>b" : "b>a", plane)
          )
      );
    endfunction
  endclass

endpackage
