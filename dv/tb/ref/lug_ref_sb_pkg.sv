package lug_ref_sb_pkg;

  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;
  import lug_ref_pkg::*;
  import lug_ref_model_pkg::*;
  import lug_ref_sw_pkg::*;

  // where the plane taps deliver whole frames
  virtual class lug_ref_frame_sink;
    pure virtual function void on_frame(int side, bit transmit, int plane, lug_tb_frame frame);
  endclass

  // frames of interest kept for latency measurements
  class lug_ref_trace_entry;
    int side;
    bit transmit;
    int plane;
    frame_kind_e kind;
    bit [23:0] dest_qpn;
    psn_t psn;
    bit rtx;
    bit [3:0] reason;
    longint first_beat;
    longint last_beat;
    bit [15:0] ev;
    // kept for probes and endpoint frames only
    lug_tb_frame frame;
  endclass

  class lug_ref_counts;
    longint data_sent = 0;
    longint data_received = 0;
    longint retransmits = 0;
    longint sacks_sent = 0;
    longint sacks_received = 0;
    longint nacks_sent[5] = '{0, 0, 0, 0, 0};
    longint probes = 0;
    longint endpoint_frames = 0;
    longint trimmed_arrivals = 0;
    longint drained_frames = 0;
    longint drained_trim_nacks = 0;
    longint dropped_bad = 0;
    longint unknown_qp = 0;
    longint payload_bytes_sent = 0;
    // frames checked per class: data, retransmit, control, trimmed
    longint class_frames[4] = '{0, 0, 0, 0};
    // data frames sent, by side, plane and entropy value
    longint data_per_path[int];
    // by side and plane: frames sent (data, control), bytes sent, frames and
    // bytes received, trimmed data frames received
    longint tx_data[2][4];
    longint tx_control[2][4];
    longint tx_bytes[2][4];
    longint rx_frames[2][4];
    longint rx_bytes[2][4];
    longint rx_trimmed[2][4];
    // by flow: retransmits sent, NACKs by reason sent and received
    longint flow_retransmits[int];
    longint flow_nacks_sent[int][5];
    longint flow_nacks_received[int][5];
    // requester CQEs by status, responder CQEs, by side
    longint cqes_by_status[2][16];
    longint responder_cqes[2];
  endclass

  // Checks every frame at the fabric ports and every CQE against the
  // reference model, and keeps the four invariants.
  class lug_ref_scoreboard extends lug_ref_frame_sink;
    string name;
    lug_tb_log log;
    lug_ref_model model;
    lug_ref_codec codec;
    lug_ref_counts counts;
    int planes;
    lug_ref_mem host[2];
    lug_ref_flow by_responder[2][int];
    lug_ref_flow by_requester[2][int];
    // by flow: an earlier connection that the flow's responder still holds
    lug_ref_flow kept_responder[int];
    bit [1:0] path_state[int][int];
    longint retry_bound[int];
    bit bound_reported[int];
    bit plane_up[2][];
    longint plane_down_since[2][];
    int plane_grace = 32;
    bit [5:0] dscp_data = 6'd10;
    bit [5:0] dscp_rtx = 6'd12;
    bit [5:0] dscp_ctrl = 6'd46;
    bit [7:0] allowed_errors[$];
    bit strict_trim_answers = 1;
    // sequence numbers whose trimmed NACK was drained with its plane, per flow
    longint drained_trims[int][$];
    bit tracing = 0;
    bit frames_checked = 1;
    longint frames_ignored = 0;
    lug_ref_trace_entry trace[$];
    longint now = 0;
    longint cqes_checked = 0;
    longint bytes_checked = 0;

    function new(string name, int planes);
      this.name = name;
      this.planes = planes;
      log = new(name);
      model = new({name, " model"});
      model.log = log;
      codec = new();
      counts = new();
      for (int side = 0; side < 2; side++) begin
        plane_up[side] = new[planes];
        plane_down_since[side] = new[planes];
        for (int plane = 0; plane < planes; plane++) plane_up[side][plane] = 1;
      end
    endfunction

    function lug_ref_flow add_flow(lug_ref_qp_cfg cfg);
      lug_ref_flow flow = model.add_flow(cfg);
      by_requester[cfg.requester_instance][int'(cfg.requester_qpn)] = flow;
      by_responder[cfg.responder_instance][int'(cfg.responder_qpn)] = flow;
      retry_bound[flow.id] = 0;
      return flow;
    endfunction

    // forget every flow, as after a reset that ends them
    function void drop_flows();
      for (int side = 0; side < 2; side++) begin
        by_requester[side].delete();
        by_responder[side].delete();
      end
      model.flows.delete();
      kept_responder.delete();
      path_state.delete();
      retry_bound.delete();
      bound_reported.delete();
    endfunction

    // The responder of a flow whose requester alone was reset keeps the
    // earlier connection, so its arrivals, SACKs, NACKs and CQEs are judged
    // against that connection's flow.
    function void keep_responder(lug_ref_flow flow, lug_ref_flow earlier);
      kept_responder[flow.id] = earlier;
    endfunction

    local function lug_ref_flow responder_view(lug_ref_flow flow);
      return kept_responder.exists(flow.id) ? kept_responder[flow.id] : flow;
    endfunction

    // only (plane, entropy value) pairs named here may carry the flow's data
    function void add_path(lug_ref_flow flow, int plane, bit [15:0] ev, bit [1:0] state);
      path_state[flow.id][(plane<<16)|int'(ev)] = state;
    endfunction

    // ACK timeout schedule summed over the retry limit, plus slack
    function void set_retry_bound(lug_ref_flow flow, int ack_timeout_ticks, int tick_cycles,
                                  int linear, int cap_ticks, int slack_cycles);
      longint total = 0;
      longint timeout = ack_timeout_ticks;
      for (int expiry = 0; expiry <= flow.cfg.retry_limit; expiry++) begin
        if (expiry > 0) begin
          if (expiry < linear) timeout += ack_timeout_ticks;
          else timeout *= 2;
          if (cap_ticks > 0 && timeout > cap_ticks) timeout = cap_ticks;
        end
        total += timeout;
      end
      retry_bound[flow.id] = total * tick_cycles + slack_cycles;
    endfunction

    function void set_plane_up(int side, int plane, bit up);
      if (plane_up[side][plane] && !up) begin
        plane_down_since[side][plane] = now;
        // frames queued for the plane are drained inside the design, SACKs included
        model.link_down_seen = 1;
      end
      plane_up[side][plane] = up;
    endfunction

    local function void error(string message);
      log.error($sformatf("cycle %0d: %s", now, message));
    endfunction

    virtual function void on_frame(int side, bit transmit, int plane, lug_tb_frame frame);
      lug_ref_header header = new();
      frame_kind_e kind = codec.decode_header(frame, header);
      string where = $sformatf(
          "%s %s plane %0d", side == 0 ? "a" : "b", transmit ? "tx" : "rx", plane
      );

      if (!frames_checked) begin
        frames_ignored++;
        return;
      end
      count_frame(side, transmit, plane, kind, frame);
      if (tracing) record(side, transmit, plane, kind, header, frame);
      if (kind == FrameBad || kind == FrameOther) begin
        if (transmit)
          error($sformatf("%s: frame of %0d bytes is not a transport frame", where, frame.length()
                ));
        else counts.dropped_bad++;
        return;
      end
      if (!transmit) check_received_class(where, kind, header, frame);
      if (!header.trimmed && !header.icrc_ok) begin
        if (transmit) error($sformatf("%s: bad ICRC on opcode %02h", where, header.opcode));
        else counts.dropped_bad++;
        return;
      end
      if (transmit) begin
        if (header.trimmed) error($sformatf("%s: trimmed frame on a transmit port", where));
        check_class(where, kind, header);
      end

      case (kind)
        FrameData: data_frame(side, transmit, plane, frame, header, where);
        FrameSack: sack_frame(side, transmit, frame, header, where);
        FrameNack: nack_frame(side, transmit, frame, header, where);
        FrameProbe: counts.probes++;
        default: counts.endpoint_frames++;
      endcase
    endfunction

    local function void check_class(string where, frame_kind_e kind, lug_ref_header header);
      bit [5:0] dscp = kind == FrameData ? (header.rtx ? dscp_rtx : dscp_data) : dscp_ctrl;
      bit [1:0] ecn = kind == FrameData ? 2'b10 : 2'b00;
      if (header.dscp != dscp || header.ecn != ecn)
        error($sformatf(
              "%s: opcode %02h with DSCP %0d ECN %b, expected %0d %b",
              where,
              header.opcode,
              header.dscp,
              header.ecn,
              dscp,
              ecn
              ));
    endfunction

    local function void count_frame(int side, bit transmit, int plane, frame_kind_e kind,
                                    lug_tb_frame frame);
      if (plane > 3) return;
      if (transmit) begin
        if (kind == FrameData) counts.tx_data[side][plane]++;
        else counts.tx_control[side][plane]++;
        counts.tx_bytes[side][plane] += frame.length();
      end else begin
        counts.rx_frames[side][plane]++;
        counts.rx_bytes[side][plane] += frame.length();
        if (kind == FrameData && frame.length() >= RequestOffset &&
            frame.length() < EthLength + Ipv6Length + int'(frame.payload_length_field()))
          counts.rx_trimmed[side][plane]++;
      end
    endfunction

    // The fabric changes only ECN and, on a trim, the codepoint, so a frame
    // arrives with its class's codepoint or, cut short, with the trimmed one.
    local function void check_received_class(string where, frame_kind_e kind,
                                             lug_ref_header header, lug_tb_frame frame);
      bit [5:0] dscp = kind == FrameData ? (header.rtx ? dscp_rtx : dscp_data) : dscp_ctrl;
      bit short_frame = frame.length() < EthLength + Ipv6Length + header.payload_length;
      if (short_frame) begin
        counts.class_frames[3]++;
        if (kind != FrameData)
          error($sformatf("%s: opcode %02h arrived cut short", where, header.opcode));
        if (header.dscp != codec.trimmed_dscp)
          error($sformatf(
                "%s: trimmed opcode %02h with DSCP %0d, expected %0d",
                where,
                header.opcode,
                header.dscp,
                codec.trimmed_dscp
                ));
        return;
      end
      counts.class_frames[kind == FrameData ? (header.rtx ? 1 : 0) : 2]++;
      if (header.dscp != dscp)
        error($sformatf(
              "%s: whole opcode %02h arrived with DSCP %0d, expected %0d",
              where,
              header.opcode,
              header.dscp,
              dscp
              ));
    endfunction

    local function void record(int side, bit transmit, int plane, frame_kind_e kind,
                               lug_ref_header header, lug_tb_frame frame);
      lug_ref_trace_entry entry = new();
      entry.side = side;
      entry.transmit = transmit;
      entry.plane = plane;
      entry.kind = kind;
      entry.dest_qpn = header.dest_qpn;
      entry.psn = header.psn;
      entry.rtx = header.rtx;
      entry.ev = header.ev;
      if (kind inside {FrameProbe, FrameEndpointRequest, FrameEndpointReply}) entry.frame = frame;
      entry.first_beat = frame.ingress_cycle;
      entry.last_beat = frame.release_cycle;
      if (kind == FrameNack && frame.length() > RequestOffset + 4)
        entry.reason = frame.data[RequestOffset+4][7:4];
      trace.push_back(entry);
    endfunction

    local function void data_frame(int side, bit transmit, int plane, lug_tb_frame frame,
                                   lug_ref_header header, string where);
      lug_ref_packet packet = codec.decode_data(frame, header);
      int responder = transmit ? 1 - side : side;
      lug_ref_flow flow;
      if (packet == null) begin
        if (transmit) error($sformatf("%s: data frame shorter than its header stack", where));
        return;
      end
      packet.plane = plane;
      if (!by_responder[responder].exists(int'(header.dest_qpn))) begin
        counts.unknown_qp++;
        if (transmit) error($sformatf("%s: %s for no known flow", where, packet.text()));
        return;
      end
      flow = by_responder[responder][int'(header.dest_qpn)];

      if (transmit) begin
        if (flow.cfg.requester_instance != side)
          error($sformatf("%s: %s sent by the wrong side", where, packet.text()));
        counts.data_sent++;
        counts.data_per_path[(side << 20) | (plane << 16) | int'(header.ev)]++;
        counts.payload_bytes_sent += packet.payload.size();
        if (packet.rtx) begin
          counts.retransmits++;
          counts.flow_retransmits[flow.id]++;
        end
        check_path(flow, side, plane, header.ev, where, packet, frame.ingress_cycle);
        model.check_sent(flow, packet, now);
      end else begin
        counts.data_received++;
        if (packet.trimmed) counts.trimmed_arrivals++;
        void'(model.arrive(responder_view(flow), packet, now));
      end
    endfunction

    // Only GOOD paths, only planes that are up. A frame that started before
    // its plane went down may finish, so the plane is judged at the first beat.
    local function void check_path(lug_ref_flow flow, int side, int plane, bit [15:0] ev,
                                   string where, lug_ref_packet packet, longint first_beat);
      int key = (plane << 16) | int'(ev);
      if (!plane_up[side][plane] && first_beat - plane_down_since[side][plane] > plane_grace)
        error($sformatf("%s: %s on a plane that is down", where, packet.text()));
      if (!path_state.exists(flow.id)) return;
      if (!path_state[flow.id].exists(key))
        error($sformatf(
              "%s: %s on entropy value %04h, not a path of the flow", where, packet.text(), ev));
      else if (path_state[flow.id][key] != PathGood)
        error($sformatf(
              "%s: %s on entropy value %04h in state %0d",
              where,
              packet.text(),
              ev,
              path_state[flow.id][key]
              ));
    endfunction

    local function void sack_frame(int side, bit transmit, lug_tb_frame frame,
                                   lug_ref_header header, string where);
      lug_ref_sack sack = codec.decode_sack(frame, header);
      int requester = transmit ? 1 - side : side;
      lug_ref_flow flow;
      if (!by_requester[requester].exists(int'(header.dest_qpn))) begin
        counts.unknown_qp++;
        if (transmit) error($sformatf("%s: %s for no known flow", where, sack.text()));
        return;
      end
      flow = by_requester[requester][int'(header.dest_qpn)];
      if (transmit) begin
        counts.sacks_sent++;
        model.check_sack(responder_view(flow), sack);
      end else begin
        counts.sacks_received++;
        model.apply_sack(flow, sack, now);
      end
    endfunction

    local function void nack_frame(int side, bit transmit, lug_tb_frame frame,
                                   lug_ref_header header, string where);
      lug_ref_nack nack = codec.decode_nack(frame, header);
      int requester = transmit ? 1 - side : side;
      lug_ref_flow flow;
      if (nack.psn != header.psn)
        error($sformatf("%s: %s with BTH PSN %06h", where, nack.text(), header.psn));
      if (!by_requester[requester].exists(int'(header.dest_qpn))) begin
        counts.unknown_qp++;
        if (transmit) error($sformatf("%s: %s for no known flow", where, nack.text()));
        return;
      end
      flow = by_requester[requester][int'(header.dest_qpn)];
      if (transmit) begin
        if (nack.reason <= 4) begin
          counts.nacks_sent[nack.reason]++;
          counts.flow_nacks_sent[flow.id][nack.reason]++;
        end
        model.check_nack(responder_view(flow), nack);
      end else begin
        if (nack.reason <= 4) counts.flow_nacks_received[flow.id][nack.reason]++;
        model.apply_nack(flow, nack, now);
      end
    endfunction

    // A control frame queued on a plane when its link dropped is drained
    // inside the design. A trimmed NACK queued no later than plane_grace
    // cycles after the drop counts as the answer to its trimmed arrival, and
    // the end-of-test check then wants the packet received again. Any other
    // trimmed NACK lost so stays unanswered.
    function void on_drained(int side, int plane, lug_tb_frame frame, longint queued,
                             longint down_since);
      lug_ref_header header = new();
      frame_kind_e kind = codec.decode_header(frame, header);
      lug_ref_nack nack;
      lug_ref_flow flow;
      counts.drained_frames++;
      if (kind != FrameNack) return;
      nack = codec.decode_nack(frame, header);
      if (nack.reason != ReasonTrimmed || down_since < 0 || queued < 0 ||
          queued > down_since + plane_grace)
        return;
      if (!by_requester[1-side].exists(int'(header.dest_qpn))) return;
      flow = by_requester[1-side][int'(header.dest_qpn)];
      model.check_nack(flow, nack);
      drained_trims[flow.id].push_back(model.sequence_of(flow, nack.psn, flow.rsp_cum));
      counts.drained_trim_nacks++;
      $display("%s: cycle %0d: trimmed NACK of %s PSN %06h attempt %0d drained with plane %0d of %s",
               name, now, flow.cfg.name, nack.psn, nack.attempt, plane, side == 0 ? "a" : "b");
    endfunction

    // every sent packet acknowledged or its QP in error within the bound
    function void tick(longint cycle);
      now = cycle;
      foreach (model.flows[id]) begin
        lug_ref_flow flow = model.flows[id];
        longint oldest;
        if (flow.error || retry_bound[id] == 0 || bound_reported.exists(id)) continue;
        if (flow.cum >= flow.sent_end || !flow.first_sent.first(oldest)) continue;
        while (flow.sacked.exists(oldest)) if (!flow.first_sent.next(oldest)) break;
        if (flow.sacked.exists(oldest)) continue;
        if (cycle - flow.first_sent[oldest] > retry_bound[id]) begin
          error($sformatf(
                "%s: PSN %06h sent at cycle %0d neither acknowledged nor in error after %0d cycles",
                flow.cfg.name,
                model.psn_of(
                    flow, oldest
                ),
                flow.first_sent[oldest],
                retry_bound[id]
                ));
          bound_reported[id] = 1;
        end
      end
    endfunction

    // a CQE found by software at one side
    function void on_cqe(int side, lug_ref_cqe cqe);
      lug_ref_flow flow;
      lug_ref_cqe expected;
      string text;
      cqes_checked++;
      if (cqe.kind == CqeKindResponder) counts.responder_cqes[side]++;
      else counts.cqes_by_status[side][cqe.status[3:0]]++;
      if (cqe.kind == CqeKindResponder) begin
        if (!by_responder[side].exists(int'(cqe.qpn))) begin
          error($sformatf("side %0d: responder CQE for no known flow: %s", side, cqe.text()));
          return;
        end
        flow = responder_view(by_responder[side][int'(cqe.qpn)]);
        if (flow.responder_cqes.size() == 0) begin
          error($sformatf(
                "%s: responder CQE before its message arrived whole: %s", flow.cfg.name, cqe.text()
                ));
          return;
        end
        expected = flow.responder_cqes.pop_front();
        text = expected.differences(cqe);
        if (text != "")
          error($sformatf(
                "%s: responder CQE differs in%s: seen %s, expected %s",
                flow.cfg.name,
                text,
                cqe.text(),
                expected.text()
                ));
        check_range(flow, side, flow.responder_ranges.pop_front());
        return;
      end

      if (!by_requester[side].exists(int'(cqe.qpn))) begin
        error($sformatf("side %0d: requester CQE for no known flow: %s", side, cqe.text()));
        return;
      end
      flow = by_requester[side][int'(cqe.qpn)];
      if (flow.requester_cqes.size() == 0 && cqe.status != StatusSuccess && !flow.error) begin
        if (!error_allowed(cqe.status))
          error($sformatf("%s: unexpected error CQE: %s", flow.cfg.name, cqe.text()));
        model.set_error(flow, cqe.status, 1);
      end
      if (flow.requester_cqes.size() == 0) begin
        error($sformatf(
              "%s: CQE before the placed-through PSN passed its message: %s",
              flow.cfg.name,
              cqe.text()
              ));
        return;
      end
      expected = flow.requester_cqes.pop_front();
      text = expected.differences(cqe);
      if (text != "")
        error($sformatf(
              "%s: requester CQE differs in%s: seen %s, expected %s",
              flow.cfg.name,
              text,
              cqe.text(),
              expected.text()
              ));
      if (cqe.status == StatusSuccess && expected.status == StatusSuccess)
        check_message_placed(flow, cqe);
    endfunction

    function bit error_allowed(bit [7:0] status);
      foreach (allowed_errors[index]) if (allowed_errors[index] == status) return 1;
      return 0;
    endfunction

    // the message's bytes at the responder, byte for byte
    local function void check_message_placed(lug_ref_flow flow, lug_ref_cqe cqe);
      lug_ref_msg msg = null;
      bytes_t seen;
      foreach (flow.msgs[index])
      if (flow.msgs[index].sq_index == cqe.sq_index && flow.msgs[index].wqe.wr_id == cqe.wr_id) begin
        msg = flow.msgs[index];
        break;
      end
      if (msg == null) begin
        error($sformatf("%s: success CQE names no posted message: %s", flow.cfg.name, cqe.text()));
        return;
      end
      if (host[flow.cfg.responder_instance] == null) begin
        error($sformatf("%s: no responder memory to check wr_id %h against", flow.cfg.name,
                        cqe.wr_id));
        return;
      end
      host[flow.cfg.responder_instance].read(msg.wqe.remote_va, int'(msg.wqe.length), seen);
      foreach (seen[index])
      if (seen[index] != msg.data[index]) begin
        error($sformatf(
              "%s: responder memory at %h is %02h, expected %02h (wr_id %h)",
              flow.cfg.name,
              msg.wqe.remote_va + index,
              seen[index],
              msg.data[index],
              msg.wqe.wr_id
              ));
        return;
      end
      bytes_checked += seen.size();
    endfunction

    local function void check_range(lug_ref_flow flow, int side, lug_ref_rsp_msg range);
      bytes_t seen;
      if (range == null || !range.va_known || host[side] == null) return;
      host[side].read(range.va, int'(range.length), seen);
      foreach (seen[index]) begin
        longint unsigned address = range.va + index;
        if (flow.expected_memory.exists(
                address
            ) && seen[index] != flow.expected_memory[address]) begin
          error($sformatf(
                "%s: WriteIMM %0d completed before its byte at %h was placed",
                flow.cfg.name,
                range.imm_msn,
                address
                ));
          return;
        end
      end
    endfunction

    // at the end of a test: everything completed, answered and placed
    function void final_check(bit expect_all_complete = 1);
      foreach (model.flows[id]) begin
        lug_ref_flow flow = model.flows[id];
        string name = flow.cfg.name;
        if (flow.requester_cqes.size() != 0)
          error($sformatf(
                "%s: %0d expected requester CQEs never seen, first %s",
                name,
                flow.requester_cqes.size(),
                flow.requester_cqes[0].text()
                ));
        if (flow.responder_cqes.size() != 0 && !flow.rsp_closed)
          error($sformatf(
                "%s: %0d expected responder CQEs never seen, first %s",
                name,
                flow.responder_cqes.size(),
                flow.responder_cqes[0].text()
                ));
        if (expect_all_complete && flow.oldest_open != flow.msgs.size())
          error($sformatf(
                "%s: %0d of %0d messages not completed",
                name,
                flow.msgs.size() - flow.oldest_open,
                flow.msgs.size()
                ));
        if (flow.rsp_seq_holes.num() != 0 && !model.link_down_seen)
          error($sformatf("%s: %0d SACK sequence numbers never sent", name, flow.rsp_seq_holes.num()
                ));
        if (!flow.error && flow.unsent.num() != 0) begin
          longint first;
          void'(flow.unsent.first(first));
          error($sformatf(
                "%s: %0d PSNs passed by later new PSNs never sent, first %06h",
                name,
                flow.unsent.num(),
                model.psn_of(
                    flow, first
                )
                ));
        end
        if (drained_trims.exists(id) && !flow.error && !flow.rsp_closed)
          foreach (drained_trims[id][index]) begin
            longint number = drained_trims[id][index];
            if (!flow.received.exists(number) && number >= flow.rsp_cum)
              error($sformatf("%s: PSN %06h never received after its trimmed NACK was drained",
                              name, model.psn_of(flow, number)));
          end
        if (strict_trim_answers && !flow.rsp_closed && model.unanswered_trims(flow) != 0)
          error(
              $sformatf(
              "%s: %0d trimmed arrivals without a trimmed NACK", name, model.unanswered_trims(flow)
              ));
        if (!flow.error && !flow.rsp_error) check_expected_memory(flow);
      end
    endfunction

    local function void check_expected_memory(lug_ref_flow flow);
      lug_ref_mem memory = host[flow.cfg.responder_instance];
      bytes_t seen;
      if (memory == null) return;
      foreach (flow.expected_memory[address]) begin
        memory.read(address, 1, seen);
        if (seen[0] != flow.expected_memory[address]) begin
          error($sformatf(
                "%s: responder memory at %h is %02h, expected %02h",
                flow.cfg.name,
                address,
                seen[0],
                flow.expected_memory[address]
                ));
          return;
        end
      end
      bytes_checked += flow.expected_memory.num();
    endfunction

    function string report();
      return $sformatf(
          {
            "%s: data sent %0d (retransmits %0d, %0d payload bytes) received %0d (trimmed %0d), ",
            "SACKs sent %0d received %0d, NACKs trimmed %0d resource %0d access %0d remote %0d, ",
            "probes %0d, endpoint %0d, dropped bad %0d, CQEs checked %0d, bytes checked %0d, ",
            "control frames drained %0d (trimmed NACKs %0d)"
          },
          name,
          counts.data_sent,
          counts.retransmits,
          counts.payload_bytes_sent,
          counts.data_received,
          counts.trimmed_arrivals,
          counts.sacks_sent,
          counts.sacks_received,
          counts.nacks_sent[1],
          counts.nacks_sent[2],
          counts.nacks_sent[3],
          counts.nacks_sent[4],
          counts.probes,
          counts.endpoint_frames,
          counts.dropped_bad,
          cqes_checked,
          bytes_checked,
          counts.drained_frames,
          counts.drained_trim_nacks
      );
    endfunction
  endclass

endpackage
