// reference model
package lug_path_model_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  localparam int Paths = PathsPerProfile;
  localparam int ScoreMax = 15;
  localparam int LossMax = 3;

  typedef struct {
    bit no_path;
    int path;
    int plane;
    bit [EvW-1:0] ev;
    bit gate_push;
    bit gate_open;
  } pick_t;

  typedef struct {
    bit found;
    int path;
    int plane;
    bit [EvW-1:0] ev;
    int peer;
  } probe_t;

  class path_model;
    // profiles
    bit pvalid[NumPathProfiles][Paths];
    int pplane[NumPathProfiles][Paths];
    bit [EvW-1:0] pev[NumPathProfiles][Paths];
    int score_limit[NumPathProfiles];
    int skip_rot[NumPathProfiles];
    int loss_limit[NumPathProfiles];
    int min_good[NumPathProfiles];
    int decay_sacks[NumPathProfiles];

    // QPs
    bit live[NumQp];
    bit known[NumQp];
    int profile[NumQp];
    int peer[NumQp];
    int ptr[NumQp];
    int probe_ptr[NumQp];
    int sacks[NumQp];
    bit closed[NumQp];
    path_state_e st[NumQp][Paths];
    int loss[NumQp][Paths];
    int score[NumQp][Paths];
    longint sel[NumQp][NumPlanes];

    // peers and planes
    bit peer_valid[NumPeers];
    bit [127:0] peer_gid[NumPeers];
    bit [NumPlanes-1:0] peer_mask[NumPeers];
    bit peer_seq_valid[NumPeers];
    bit [15:0] peer_seq[NumPeers];
    bit [NumPlanes-1:0] local_mask;
    bit [15:0] local_seq;
    bit [NumPlanes-1:0] egress_high;

    // totals
    longint skips;
    longint recoveries;
    longint bads;

    function new();
      reset();
    endfunction

    function void reset();
      for (int p = 0; p < NumPathProfiles; p++) begin
        score_limit[p] = 4;
        skip_rot[p] = 4;
        loss_limit[p] = 2;
        min_good[p] = 2;
        decay_sacks[p] = 8;
        for (int e = 0; e < Paths; e++) begin
          pvalid[p][e] = 0;
          pplane[p][e] = 0;
          pev[p][e] = '0;
        end
      end
      for (int q = 0; q < NumQp; q++) begin
        live[q] = 0;
        known[q] = 0;
        closed[q] = 0;
        profile[q] = 0;
        peer[q] = 0;
      end
      for (int r = 0; r < NumPeers; r++) begin
        peer_valid[r] = 0;
        peer_seq_valid[r] = 0;
        peer_mask[r] = '1;
      end
      local_mask = '0;
      local_seq = '0;
      egress_high = '0;
      skips = 0;
      recoveries = 0;
      bads = 0;
    endfunction

    // the rotation starts at the QP index modulo the smallest power of two
    // above the profile's highest valid entry, or at 0 before the first
    // context write
    function int start_ptr(int q);
      int top = 0;
      int span = 1;
      if (!known[q]) return 0;
      for (int e = 0; e < Paths; e++) if (pvalid[profile[q]][e]) top = e;
      while (span <= top) span *= 2;
      return q % span;
    endfunction

    function void qp_ready(int q);
      live[q] = 1;
      ptr[q] = start_ptr(q);
      probe_ptr[q] = 0;
      sacks[q] = 0;
      closed[q] = 0;
      for (int e = 0; e < Paths; e++) begin
        st[q][e] = PathGood;
        loss[q][e] = 0;
        score[q][e] = 0;
      end
      for (int k = 0; k < NumPlanes; k++) sel[q][k] = 0;
    endfunction

    function bit [NumPlanes-1:0] usable(int q);
      bit [NumPlanes-1:0] mask;
      mask = '1;
      if (peer[q] < NumPeers && peer_valid[peer[q]]) mask = peer_mask[peer[q]];
      return local_mask & mask;
    endfunction

    function bit on_usable(int q, int e);
      int pr = profile[q];
      bit [NumPlanes-1:0] u = usable(q);
      return pvalid[pr][e] && u[pplane[pr][e]];
    endfunction

    function bit selectable(int q);
      for (int e = 0; e < Paths; e++) begin
        if (on_usable(q, e) && (st[q][e] == PathGood || st[q][e] == PathSkip)) return 1;
      end
      return 0;
    endfunction

    // lowest member at or after the pointer, else the lowest
    function int rotate(bit cand[Paths], int from, output bit wrapped);
      for (int e = from; e < Paths; e++) begin
        if (cand[e]) begin
          wrapped = (e == Paths - 1);
          return e;
        end
      end
      for (int e = 0; e < Paths; e++) begin
        if (cand[e]) begin
          wrapped = 1;
          return e;
        end
      end
      wrapped = 0;
      return -1;
    endfunction

    // end of a rotation
    function void rotation_end(int q);
      for (int e = 0; e < Paths; e++) begin
        if (st[q][e] == PathSkip) begin
          if (score[q][e] <= 1) begin
            st[q][e] = PathGood;
            score[q][e] = 0;
          end else begin
            score[q][e]--;
          end
        end
      end
    endfunction

    function pick_t select(tx_cmd_t cmd);
      pick_t r;
      int q = cmd.qp;
      int pr = profile[q];
      bit [NumPlanes-1:0] u;
      bit [NumPlanes-1:0] room;
      bit c0[Paths];
      bit c1[Paths];
      bit c2[Paths];
      bit c3[Paths];
      bit any0, any1, any2, any3;
      bit recover;
      bit wrapped;
      int min_score;
      int e;

      r = '{no_path: 0, path: 0, plane: 0, ev: '0, gate_push: 0, gate_open: 0};
      if (cmd.kind == CmdErr || cmd.kind == CmdRelease) return r;
      if (!live[q]) begin
        r.no_path = 1;
        return r;
      end
      u = usable(q);
      room = u & ~egress_high;
      any0 = 0;
      any1 = 0;
      any2 = 0;
      any3 = 0;
      min_score = 99;
      for (int p = 0; p < Paths; p++) begin
        bit gu = on_usable(q, p) && st[q][p] == PathGood;
        bit avoid = cmd.kind == CmdRtx && cmd.avoid_valid && cmd.avoid_path == p;
        c0[p] = gu && room[pplane[pr][p]] && !avoid;
        c1[p] = gu && !avoid;
        c2[p] = gu;
        any0 |= c0[p];
        any1 |= c1[p];
        any2 |= c2[p];
        if (on_usable(q, p) && st[q][p] == PathSkip && score[q][p] < min_score) begin
          min_score = score[q][p];
        end
      end
      for (int p = 0; p < Paths; p++) begin
        c3[p] = on_usable(q, p) && st[q][p] == PathSkip && score[q][p] == min_score;
        any3 |= c3[p];
      end
      recover = 0;
      if (any0) e = rotate(c0, ptr[q], wrapped);
      else if (any1) e = rotate(c1, ptr[q], wrapped);
      else if (any2) e = rotate(c2, ptr[q], wrapped);
      else if (any3) begin
        e = rotate(c3, ptr[q], wrapped);
        recover = 1;
      end else begin
        r.no_path = 1;
        if (!closed[q]) begin
          closed[q]   = 1;
          r.gate_push = 1;
          r.gate_open = 0;
        end
        return r;
      end
      if (wrapped) rotation_end(q);
      if (recover) begin
        st[q][e] = PathGood;
        score[q][e] = 0;
        recoveries++;
      end
      ptr[q] = (e + 1) % Paths;
      r.path = e;
      r.plane = pplane[pr][e];
      r.ev = pev[pr][e];
      sel[q][r.plane]++;
      if (closed[q]) begin
        closed[q]   = 0;
        r.gate_push = 1;
        r.gate_open = 1;
      end
      return r;
    endfunction

    // mean test of a raised path: score * N > sum + limit * N over the good
    // valid entries, and the path's plane keeps more than the minimum
    function bit skip_due(int q, int e);
      int pr = profile[q];
      int n = 0;
      int sum = 0;
      int same = 0;
      for (int p = 0; p < Paths; p++) begin
        if (pvalid[pr][p] && st[q][p] == PathGood) begin
          n++;
          sum += score[q][p];
          if (pplane[pr][p] == pplane[pr][e]) same++;
        end
      end
      return score[q][e] * n > sum + score_limit[pr] * n && same > min_good[pr];
    endfunction

    // returns 1 when the path became ASSUMED_BAD
    function bit path_event(int q, int e, path_evt_kind_e kind, bit [7:0] weight);
      int pr = profile[q];
      int l;
      bit scored;
      bit bad = 0;
      if (!live[q]) return 0;
      scored = st[q][e] == PathGood && pvalid[pr][e];
      case (kind)
        PathEvtEcn, PathEvtTrim: begin
          if (scored) begin
            int raise = (weight == 0) ? 1 : (weight > 4) ? 4 : int'(weight);
            score[q][e] = (score[q][e] + raise > ScoreMax) ? ScoreMax : score[q][e] + raise;
            if (skip_due(q, e)) begin
              st[q][e] = PathSkip;
              score[q][e] = (skip_rot[pr] == 0) ? 1 : skip_rot[pr];
              skips++;
            end
          end
        end
        PathEvtClean: begin
          if (scored && score[q][e] > 0) score[q][e]--;
        end
        PathEvtTimeout: begin
          if (st[q][e] == PathGood || st[q][e] == PathSkip) begin
            l = loss[q][e] + 1;
            if (l > LossMax) l = LossMax;
            if (loss_limit[pr] != 0 && l >= loss_limit[pr]) begin
              st[q][e] = PathAssumedBad;
              loss[q][e] = 0;
              score[q][e] = 0;
              bads++;
              bad = 1;
            end else begin
              loss[q][e] = l;
            end
          end
        end
        default: loss[q][e] = 0;
      endcase
      // every SACK counts toward the next decay step of the QP's good scores
      if (kind == PathEvtEcn || kind == PathEvtClean) begin
        sacks[q] = (sacks[q] + 1) % 16;
        if (decay_sacks[pr] != 0 && sacks[q] >= decay_sacks[pr]) begin
          sacks[q] = 0;
          for (int p = 0; p < Paths; p++) begin
            if (st[q][p] == PathGood && score[q][p] > 0) score[q][p]--;
          end
        end
      end
      return bad;
    endfunction

    function bit has_bad(int q);
      int pr = profile[q];
      for (int e = 0; e < Paths; e++) begin
        if (st[q][e] == PathAssumedBad && pvalid[pr][e]) return 1;
      end
      return 0;
    endfunction

    function probe_t next_probe(int q);
      probe_t r;
      bit cand[Paths];
      bit any;
      bit wrapped;
      int pr = profile[q];
      any = 0;
      r.found = 0;
      for (int e = 0; e < Paths; e++) begin
        cand[e] = st[q][e] == PathAssumedBad && on_usable(q, e);
        any |= cand[e];
      end
      if (!live[q] || !any) return r;
      r.found = 1;
      r.path = rotate(cand, probe_ptr[q], wrapped);
      r.plane = pplane[pr][r.path];
      r.ev = pev[pr][r.path];
      r.peer = peer[q] % NumPeers;
      probe_ptr[q] = (r.path + 1) % Paths;
      return r;
    endfunction

    // returns 1 when the gate reopens
    function bit probe_reply(int q, int e, output bit restored);
      restored = 0;
      if (st[q][e] != PathAssumedBad) return 0;
      st[q][e] = PathGood;
      loss[q][e] = 0;
      score[q][e] = 0;
      restored = 1;
      if (live[q] && closed[q] && selectable(q)) begin
        closed[q] = 0;
        return 1;
      end
      return 0;
    endfunction

    function bit state_write(int q, int e, path_state_e s, int l, int sc);
      st[q][e] = s;
      loss[q][e] = l;
      score[q][e] = sc;
      if (live[q] && closed[q] && selectable(q)) begin
        closed[q] = 0;
        return 1;
      end
      return 0;
    endfunction

    function bit peer_update(int r, bit [NumPlanes-1:0] mask, bit [15:0] seq, output bit changed);
      bit [15:0] diff;
      changed = 0;
      diff = seq - peer_seq[r];
      if (peer_seq_valid[r] && (diff == 0 || diff[15])) return 0;
      changed = peer_mask[r] != mask;
      peer_mask[r] = mask;
      peer_seq[r] = seq;
      peer_seq_valid[r] = 1;
      return 1;
    endfunction

    function int state_count(int q, path_state_e s);
      int n = 0;
      for (int e = 0; e < Paths; e++) begin
        if (pvalid[profile[q]][e] && st[q][e] == s) n++;
      end
      return n;
    endfunction
  endclass

endpackage
