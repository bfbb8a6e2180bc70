package lug_ref_model_pkg;

  import lug_tb_pkg::*;
  import lug_ref_pkg::*;

  // what the model needs to know of one direction of a QP pair
  class lug_ref_qp_cfg;
    string name = "flow";
    int mtu = 1024;
    int mpr_max = 16;
    int imm_ring_log2 = 4;
    bit ack_req_all = 0;
    int retry_limit = 7;
    int requester_instance = 0;
    int responder_instance = 1;
    bit [23:0] requester_qpn;
    bit [23:0] responder_qpn;
    bit [63:0] window_base;
    bit [31:0] window_len;
    bit [31:0] window_rkey;
    psn_t start_psn = 0;
  endclass

  // one posted message; sequence numbers count packets from the QP's start
  class lug_ref_msg;
    lug_ref_wqe wqe;
    bytes_t data;
    int index;
    bit [15:0] sq_index;
    longint first;
    longint last;
    bit [15:0] imm_msn;
    bit completed;
    bit [7:0] status;
    bit data_released;
  endclass

  // a WriteIMM message as the responder sees it
  class lug_ref_rsp_msg;
    bit [15:0] imm_msn;
    bit [31:0] length;
    bit [31:0] imm;
    bit [63:0] va;
    bit va_known;
    longint last_number;
  endclass

  class lug_ref_sack_record;
    longint number;
    longint cum;
    longint placed;
  endclass

  localparam int RecentSacks = 64;

  typedef enum int {
    ArrivalTrimmed,
    ArrivalDuplicate,
    ArrivalBeyond,
    ArrivalAccess,
    ArrivalNew
  } arrival_e;

  class lug_ref_flow;
    int id;
    lug_ref_qp_cfg cfg;

    // requester
    lug_ref_msg msgs[$];
    int oldest_open = 0;
    bit [15:0] next_sq_index = 0;
    bit [15:0] next_imm_msn = 0;
    longint posted_end = 0;
    longint next_new = 0;
    longint sent_end = 0;
    longint cum = 0;
    longint placed = 0;
    longint edge_seq;
    int mpr;
    int imm_limit;
    bit sack_applied = 0;
    bit [15:0] sack_seq;
    bit sacked[longint];
    int attempt[longint];
    bit [15:0] attempts_seen[longint];
    longint first_sent[longint];
    bit unsent[longint];
    longint last_progress = 0;
    bit error = 0;
    bit [7:0] error_status;
    lug_ref_cqe requester_cqes[$];
    longint sacks_applied = 0;
    longint sacks_stale = 0;
    longint sacks_beyond = 0;
    longint retransmits_seen = 0;

    // requester, active use only
    bit pending[longint];
    int imm_open = 0;
    int timeouts = 0;

    // responder
    longint rsp_cum = 0;
    longint rsp_edge;
    int rsp_mpr;
    bit received[longint];
    int arrivals[longint];
    int trimmed_arrivals[longint];
    int access_arrivals[longint];
    // Outcome of the latest arrival of each PSN and attempt. A resource NACK
    // for a buffer that was full can follow any of them.
    arrival_e outcomes[longint];
    lug_ref_rsp_msg rsp_msgs[int];
    lug_ref_rsp_msg imm_last[longint];
    bit [15:0] rsp_next_msn = 0;
    lug_ref_cqe responder_cqes[$];
    lug_ref_rsp_msg responder_ranges[$];
    byte unsigned expected_memory[longint unsigned];
    bit rsp_error = 0;
    longint rsp_failed = 0;
    // Set once the responder QP is in error. Its later arrivals are dropped
    // without an answer, and WriteIMM completions not yet written may be lost.
    bit rsp_closed = 0;
    // the first SACK after QpReady carries 0
    bit [15:0] rsp_last_seq = 16'hffff;
    longint rsp_top_seq = -1;
    bit rsp_seq_holes[longint];
    lug_ref_sack_record rsp_recent[$];
    longint rsp_last_cum = 0;
    longint rsp_last_placed = 0;
    longint duplicates = 0;
    longint new_arrivals = 0;
    int rsp_advertised = 0;
    longint mpr_grants = 0;
    longint mpr_shrinks = 0;
    longint shrinks_past_edge = 0;

    // responder, active use only
    longint rsp_placed = 0;
    bit [15:0] rsp_seq = 0;
  endclass

  // Requester and responder of every flow. Used passively it checks what a
  // design sends against the protocol; used actively (next_packet,
  // make_sack, timeout) it runs the protocol itself.
  class lug_ref_model;
    string name;
    lug_tb_log log;
    lug_ref_flow flows[int];
    bit strict_new_order = 1;
    bit keep_memory_map = 1;
    bit link_down_seen = 0;
    local int next_id = 0;

    function new(string name);
      this.name = name;
      log = new(name);
    endfunction

    // A flow is one connection. Sequence number 0 is the starting PSN, which
    // is next PSN, cumulative ack and placed-through on both sides, and the
    // edge is set to the start of its block plus the initial MPR, never
    // taken from an earlier connection of the same QP.
    function lug_ref_flow add_flow(lug_ref_qp_cfg cfg);
      lug_ref_flow flow = new();
      flow.id = next_id;
      next_id++;
      flow.cfg = cfg;
      flow.mpr = cfg.mpr_max < 1 ? 1 : (cfg.mpr_max > MaxMprBlocks ? MaxMprBlocks : cfg.mpr_max);
      flow.rsp_mpr = flow.mpr;
      flow.rsp_advertised = flow.mpr;
      flow.edge_seq = block_start(flow, 0) + longint'(BlockSize * flow.mpr);
      flow.rsp_edge = flow.edge_seq;
      flow.imm_limit = 1 << cfg.imm_ring_log2;
      flows[flow.id] = flow;
      return flow;
    endfunction

    function psn_t psn_of(lug_ref_flow flow, longint number);
      return flow.cfg.start_psn + psn_t'(number);
    endfunction

    function longint sequence_of(lug_ref_flow flow, psn_t psn, longint reference);
      return reference + longint'(psn_distance(psn, psn_of(flow, reference)));
    endfunction

    function longint block_start(lug_ref_flow flow, longint number);
      psn_t psn = psn_of(flow, number);
      return number - longint'(psn[5:0]);
    endfunction

    local function void error(lug_ref_flow flow, string message);
      log.error($sformatf("%s: %s", flow.cfg.name, message));
    endfunction

    // requester: posting and segmentation

    function lug_ref_msg post(lug_ref_flow flow, lug_ref_wqe wqe, bytes_t data);
      lug_ref_msg msg = new();
      longint packets = wqe.length == 0 ? 1 : (longint'(wqe.length) + flow.cfg.mtu - 1) / flow.cfg.mtu;
      msg.wqe = wqe;
      msg.data = data;
      msg.index = flow.msgs.size();
      msg.sq_index = flow.next_sq_index;
      flow.next_sq_index++;
      msg.first = flow.posted_end;
      msg.last = flow.posted_end + packets - 1;
      msg.imm_msn = wqe.is_imm() ? flow.next_imm_msn : 16'h0;
      if (wqe.is_imm()) flow.next_imm_msn++;
      flow.posted_end = msg.last + 1;
      flow.msgs.push_back(msg);
      return msg;
    endfunction

    function lug_ref_msg message_of(lug_ref_flow flow, longint number);
      int low = 0;
      int high = flow.msgs.size() - 1;
      while (low <= high) begin
        int middle = (low + high) / 2;
        if (flow.msgs[middle].last < number) low = middle + 1;
        else if (flow.msgs[middle].first > number) high = middle - 1;
        else return flow.msgs[middle];
      end
      return null;
    endfunction

    function lug_ref_packet expected_packet(lug_ref_flow flow, longint number);
      lug_ref_msg msg = message_of(flow, number);
      lug_ref_packet packet;
      longint offset;
      longint length;
      int first_byte;
      if (msg == null) return null;
      packet = new();
      offset = (number - msg.first) * flow.cfg.mtu;
      length = longint'(msg.wqe.length) - offset;
      if (length > flow.cfg.mtu) length = flow.cfg.mtu;
      packet.imm_op = msg.wqe.is_imm();
      packet.dest_qpn = flow.cfg.responder_qpn;
      packet.psn = psn_of(flow, number);
      packet.last_psn = psn_of(flow, msg.last);
      packet.first = number == msg.first;
      packet.last = number == msg.last;
      packet.ack_req = packet.last || flow.cfg.ack_req_all;
      packet.imm_msn = msg.imm_msn;
      packet.va = msg.wqe.remote_va + 64'(offset);
      packet.rkey = msg.wqe.rkey;
      packet.dma_len = msg.wqe.length;
      packet.imm = msg.wqe.is_imm() ? msg.wqe.imm : 32'h0;
      first_byte = int'(offset);
      if (msg.data_released) length = 0;
      packet.payload = new[int'(length)];
      foreach (packet.payload[index]) packet.payload[index] = msg.data[first_byte+index];
      return packet;
    endfunction

    // requester: a data packet seen at the requester's transmit port
    function void check_sent(lug_ref_flow flow, lug_ref_packet packet, longint now);
      longint number = sequence_of(flow, packet.psn, flow.next_new);
      lug_ref_packet expected;
      bit first_seen;
      string what = packet.text();

      if (number < 0 || number >= flow.posted_end) begin
        error(flow, $sformatf("%s: PSN of no posted message", what));
        return;
      end
      expected = expected_packet(flow, number);
      if (packet.imm_op != expected.imm_op) error(flow, {what, ": opcode"});
      if (packet.last_psn != expected.last_psn) error(flow, {what, ": METH last PSN"});
      if (packet.first != expected.first || packet.last != expected.last)
        error(flow, {what, ": METH first or last"});
      if (packet.imm_msn != expected.imm_msn)
        error(flow, $sformatf("%s: WriteIMM number, expected %0d", what, expected.imm_msn));
      if (packet.va != expected.va)
        error(flow, $sformatf("%s: RETH address, expected %h", what, expected.va));
      if (packet.rkey != expected.rkey || packet.dma_len != expected.dma_len)
        error(flow, {what, ": RETH rkey or length"});
      if (expected.imm_op && packet.imm != expected.imm) error(flow, {what, ": immediate data"});
      if (packet.ack_req != expected.ack_req) error(flow, {what, ": AckReq"});
      if (!packet.tsh) error(flow, {what, ": tsh clear"});
      if (!packet.trimmed && !message_of(flow, number).data_released) begin
        if (packet.payload.size() != expected.payload.size())
          error(flow, $sformatf(
                "%s: payload of %0d bytes, expected %0d",
                what,
                packet.payload.size(),
                expected.payload.size()
                ));
        else
          foreach (packet.payload[index])
          if (packet.payload[index] != expected.payload[index]) begin
            error(flow, $sformatf(
                  "%s: payload byte %0d is %02h, expected %02h",
                  what,
                  index,
                  packet.payload[index],
                  expected.payload[index]
                  ));
            break;
          end
      end

      // the edge as this side last learned it
      if (number >= flow.edge_seq)
        error(flow, $sformatf(
              "%s: PSN at or beyond the edge %06h", what, psn_of(flow, flow.edge_seq)));

      // Frames on different planes end in any order, so a PSN may appear
      // after a later one, and a retransmission before the first
      // transmission that waits on another plane or was drained with a plane
      // that went down. PSNs not yet seen in any attempt wait in unsent.
      first_seen = number >= flow.next_new || flow.unsent.exists(number);
      if (first_seen && packet.first && packet.imm_op) begin
        if (flow.imm_open >= flow.imm_limit)
          error(flow, $sformatf(
                "%s: WriteIMM message past the limit of %0d in flight", what, flow.imm_limit));
        flow.imm_open++;
      end
      if (number > flow.next_new && strict_new_order)
        error(flow, $sformatf("%s: PSN skipped, expected %06h", what, psn_of(flow, flow.next_new)));
      for (longint skipped = flow.next_new; skipped < number; skipped++) flow.unsent[skipped] = 1;
      flow.unsent.delete(number);
      if (number >= flow.next_new) flow.next_new = number + 1;

      if (packet.rtx != (packet.attempt != 0))
        error(flow, {what, ": rtx bit and attempt count disagree"});
      if (packet.attempt != 0) flow.retransmits_seen++;
      if (flow.attempts_seen.exists(number) && flow.attempts_seen[number][packet.attempt])
        error(flow, {what, ": this attempt was sent before"});
      flow.attempts_seen[number][packet.attempt] = 1'b1;
      if (!flow.attempt.exists(number) || packet.attempt > flow.attempt[number])
        flow.attempt[number] = packet.attempt;
      // a retransmit may leave after the SACK that acknowledged its PSN
      if (!flow.first_sent.exists(number) && number >= flow.cum) flow.first_sent[number] = now;
      if (number + 1 > flow.sent_end) flow.sent_end = number + 1;
    endfunction

    // requester: a SACK seen at the requester's receive port
    function void apply_sack(lug_ref_flow flow, lug_ref_sack sack, longint now);
      longint cum = sequence_of(flow, sack.cum_ack, flow.cum);
      longint placed = sequence_of(flow, sack.placed, flow.placed);
      longint base = sequence_of(flow, sack.base, cum);
      string  what = sack.text();

      // A SACK of another connection is dropped whole by the requester. Only
      // one beyond every PSN posted is known to be beyond the design's next
      // PSN, so one between the last PSN sent and the last posted stays an
      // error below.
      if (beyond_posted(flow, sack.cum_ack) || beyond_posted(flow, sack.placed)) begin
        flow.sacks_beyond++;
        return;
      end
      if (flow.error) return;
      if (cum < 0 || placed < 0)
        error(flow, {what, ": cumulative ack or placed-through PSN below the starting PSN"});
      if (cum > flow.sent_end) error(flow, {what, ": cumulative ack beyond every PSN sent"});
      if (placed > cum) error(flow, {what, ": placed-through PSN beyond the cumulative ack"});
      for (int bit_index = 0; bit_index < 64; bit_index++)
      if (sack.bitmap[bit_index] && base + bit_index >= flow.sent_end) begin
        error(flow, $sformatf(
              "%s: bitmask acknowledges unsent PSN %06h", what, psn_of(flow, base + bit_index)));
        break;
      end

      if (cum > flow.cum) begin
        for (longint number = flow.cum; number < cum; number++) begin
          flow.sacked.delete(number);
          flow.pending.delete(number);
          flow.first_sent.delete(number);
          flow.attempt.delete(number);
          flow.attempts_seen.delete(number);
        end
        flow.cum = cum;
        flow.last_progress = now;
        flow.timeouts = 0;
      end
      if (placed > flow.placed) begin
        flow.placed = placed;
        flow.last_progress = now;
        flow.timeouts = 0;
      end
      for (int bit_index = 0; bit_index < 64; bit_index++)
      if (sack.bitmap[bit_index] && base + bit_index >= flow.cum) begin
        flow.sacked[base+bit_index] = 1;
        flow.pending.delete(base + bit_index);
      end

      if (!flow.sack_applied || seq_newer(sack.seq, flow.sack_seq)) begin
        flow.sack_applied = 1;
        flow.sack_seq = sack.seq;
        flow.sacks_applied++;
        if (sack.mpr < 1 || sack.mpr > MaxMprBlocks)
          error(flow, $sformatf("%s: advertised MPR %0d outside 1 to 16", what, sack.mpr));
        else flow.mpr = sack.mpr;
        flow.imm_limit = sack.imm_limit;
      end else begin
        flow.sacks_stale++;
      end
      if (block_start(flow, flow.cum) + BlockSize * flow.mpr > flow.edge_seq)
        flow.edge_seq = block_start(flow, flow.cum) + BlockSize * flow.mpr;

      complete_placed(flow);
    endfunction

    // Beyond the requester's next PSN in 24-bit serial arithmetic, wherever
    // that next PSN lies between the last PSN sent and the last posted.
    function bit beyond_posted(lug_ref_flow flow, psn_t psn);
      int ahead = psn_distance(psn, psn_of(flow, flow.posted_end));
      return ahead > 0 && longint'(ahead) + flow.posted_end - flow.sent_end < 64'sd8388608;
    endfunction

    local function void complete_placed(lug_ref_flow flow);
      while (flow.oldest_open < flow.msgs.size() && flow.msgs[flow.oldest_open].last < flow.placed) begin
        lug_ref_msg msg = flow.msgs[flow.oldest_open];
        flow.requester_cqes.push_back(requester_cqe(flow, msg, StatusSuccess));
        msg.completed = 1;
        msg.status = StatusSuccess;
        if (msg.wqe.is_imm()) flow.imm_open--;
        flow.oldest_open++;
      end
    endfunction

    function lug_ref_cqe requester_cqe(lug_ref_flow flow, lug_ref_msg msg, bit [7:0] status);
      lug_ref_cqe cqe = new();
      cqe.kind = msg.wqe.is_imm() ? CqeKindWriteImm : CqeKindWrite;
      cqe.status = status;
      cqe.qpn = flow.cfg.requester_qpn;
      cqe.sq_index = msg.sq_index;
      cqe.wr_id = msg.wqe.wr_id;
      cqe.byte_len = msg.wqe.length;
      // only the responder's CQE carries the immediate data, as the work
      // engine chapter lists the requester CQE's fields under Requester
      // completion
      cqe.imm = 32'h0;
      return cqe;
    endfunction

    // Puts the requester side in error: the oldest open message gets the
    // error status (any error status when unknown) and every later one is
    // flushed.
    function void set_error(lug_ref_flow flow, bit [7:0] status, bit status_known);
      if (flow.error) return;
      flow.error = 1;
      flow.error_status = status;
      for (int index = flow.oldest_open; index < flow.msgs.size(); index++) begin
        lug_ref_cqe cqe = requester_cqe(
            flow, flow.msgs[index], index == flow.oldest_open ? status : StatusFlushed
        );
        cqe.any_error_status = index == flow.oldest_open && !status_known;
        flow.requester_cqes.push_back(cqe);
        flow.msgs[index].completed = 1;
        flow.msgs[index].status = cqe.status;
      end
      flow.oldest_open = flow.msgs.size();
    endfunction

    // requester: a NACK seen at the requester's receive port
    function void apply_nack(lug_ref_flow flow, lug_ref_nack nack, longint now);
      longint number = sequence_of(flow, nack.psn, flow.cum);
      if (flow.error) return;
      if (number < 0 || number >= flow.sent_end) begin
        error(flow, {nack.text(), ": NACK for an unsent PSN"});
        return;
      end
      case (nack.reason)
        ReasonAccess: set_error(flow, StatusRemoteAccess, 1);
        ReasonRemote: set_error(flow, StatusRemoteOp, 1);
        ReasonTrimmed, ReasonResource: begin
          if (number >= flow.cum && !flow.sacked.exists(
                  number
              ) && flow.attempt.exists(
                  number
              ) && flow.attempt[number] == int'(nack.attempt))
            flow.pending[number] = 1;
        end
        // another reason changes nothing at the requester
        default: ;
      endcase
    endfunction

    // requester, active: the next packet to send, or null
    function lug_ref_packet next_packet(lug_ref_flow flow, longint now);
      lug_ref_packet packet;
      longint number = -1;
      if (flow.error) return null;
      foreach (flow.pending[key]) begin
        number = key;
        break;
      end
      if (number >= 0) begin
        flow.pending.delete(number);
        packet = expected_packet(flow, number);
        packet.rtx = 1;
        packet.attempt = 4'(flow.attempt[number] + 1);
        flow.attempt[number] = packet.attempt;
        return packet;
      end
      if (flow.next_new >= flow.posted_end || flow.next_new >= flow.edge_seq) return null;
      packet = expected_packet(flow, flow.next_new);
      if (packet.first && packet.imm_op) begin
        if (flow.imm_open >= flow.imm_limit) return null;
        flow.imm_open++;
      end
      flow.attempt[flow.next_new] = 0;
      flow.first_sent[flow.next_new] = now;
      flow.next_new++;
      flow.sent_end = flow.next_new;
      return packet;
    endfunction

    // requester, active: ACK timer expiry
    function void timeout(lug_ref_flow flow);
      if (flow.error) return;
      flow.timeouts++;
      if (flow.timeouts > flow.cfg.retry_limit) begin
        set_error(flow, StatusRetry, 1);
        return;
      end
      if (flow.cum < flow.sent_end && !flow.sacked.exists(flow.cum)) flow.pending[flow.cum] = 1;
    endfunction

    function bit requester_idle(lug_ref_flow flow);
      return flow.error || (flow.placed == flow.posted_end && flow.cum == flow.posted_end);
    endfunction

    // responder: a data packet seen at the responder's receive port
    function arrival_e arrive(lug_ref_flow flow, lug_ref_packet packet, longint now);
      longint number = sequence_of(flow, packet.psn, flow.rsp_cum);
      longint key = number * 16 + packet.attempt;
      longint unsigned window_end = longint'(flow.cfg.window_base) + longint'(flow.cfg.window_len);

      if (packet.trimmed) begin
        flow.trimmed_arrivals[number*16+packet.attempt]++;
        return ArrivalTrimmed;
      end
      flow.arrivals[number]++;
      if (number < flow.rsp_cum || flow.received.exists(number)) begin
        flow.duplicates++;
        flow.outcomes[key] = ArrivalDuplicate;
        return ArrivalDuplicate;
      end
      if (number >= flow.rsp_edge) begin
        flow.outcomes[key] = ArrivalBeyond;
        return ArrivalBeyond;
      end
      if (packet.rkey != flow.cfg.window_rkey || packet.va < flow.cfg.window_base ||
          packet.va + longint'(packet.payload.size()) > window_end) begin
        flow.access_arrivals[number]++;
        flow.outcomes[key] = ArrivalAccess;
        return ArrivalAccess;
      end

      flow.outcomes[key] = ArrivalNew;
      flow.new_arrivals++;
      flow.received[number] = 1;
      if (keep_memory_map)
        foreach (packet.payload[index])
        flow.expected_memory[packet.va+index] = packet.payload[index];
      if (packet.imm_op) begin
        lug_ref_rsp_msg msg;
        if (!flow.rsp_msgs.exists(packet.imm_msn)) begin
          msg = new();
          msg.imm_msn = packet.imm_msn;
          msg.length = packet.dma_len;
          msg.imm = packet.imm;
          flow.rsp_msgs[packet.imm_msn] = msg;
        end
        msg = flow.rsp_msgs[packet.imm_msn];
        if (packet.first) begin
          msg.va = packet.va;
          msg.va_known = 1;
        end
        if (packet.last) begin
          msg.last_number = number;
          flow.imm_last[number] = msg;
        end
      end
      while (flow.received.exists(
          flow.rsp_cum
      )) begin
        flow.received.delete(flow.rsp_cum);
        if (flow.imm_last.exists(flow.rsp_cum)) begin
          lug_ref_rsp_msg msg = flow.imm_last[flow.rsp_cum];
          lug_ref_cqe cqe = new();
          if (msg.imm_msn != flow.rsp_next_msn)
            error(flow, $sformatf(
                  "WriteIMM number %0d completes, expected %0d", msg.imm_msn, flow.rsp_next_msn));
          flow.rsp_next_msn = msg.imm_msn + 1;
          cqe.kind = CqeKindResponder;
          cqe.status = StatusSuccess;
          cqe.qpn = flow.cfg.responder_qpn;
          cqe.byte_len = msg.length;
          cqe.imm = msg.imm;
          flow.responder_cqes.push_back(cqe);
          flow.responder_ranges.push_back(msg);
          flow.imm_last.delete(flow.rsp_cum);
          flow.rsp_msgs.delete(msg.imm_msn);
        end
        flow.rsp_cum++;
      end
      if (block_start(flow, flow.rsp_cum) + BlockSize * flow.rsp_mpr > flow.rsp_edge)
        flow.rsp_edge = block_start(flow, flow.rsp_cum) + BlockSize * flow.rsp_mpr;
      return ArrivalNew;
    endfunction

    // responder: a SACK seen at the responder's transmit port
    function void check_sack(lug_ref_flow flow, lug_ref_sack sack);
      longint cum = sequence_of(flow, sack.cum_ack, flow.rsp_cum);
      longint placed = sequence_of(flow, sack.placed, cum);
      longint base = sequence_of(flow, sack.base, cum);
      string what = sack.text();
      bit newest;

      if (sack.dest_qpn != flow.cfg.requester_qpn) error(flow, {what, ": destination QP"});
      if (cum < 0 || placed < 0)
        error(flow, $sformatf(
              "%s: cumulative ack or placed-through PSN below the starting PSN %06h",
              what,
              flow.cfg.start_psn
              ));
      if (cum > flow.rsp_cum)
        error(flow, $sformatf(
              "%s: cumulative ack beyond what arrived (%06h)", what, psn_of(flow, flow.rsp_cum)));
      if (placed > cum) error(flow, {what, ": placed-through PSN beyond the cumulative ack"});
      if (flow.rsp_error && placed > flow.rsp_failed)
        error(flow, $sformatf(
              "%s: placed-through PSN passed the failed placement of %06h",
              what,
              psn_of(
                  flow, flow.rsp_failed
              )
              ));
      newest = check_sack_order(flow, sack, cum, placed);
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        longint number = base + bit_index;
        if (sack.bitmap[bit_index] && number >= flow.rsp_cum && !flow.received.exists(number)) begin
          error(flow, $sformatf(
                "%s: bitmask reports PSN %06h, which did not arrive", what, psn_of(flow, number)));
          break;
        end
      end
      if (sack.mpr < 1 || sack.mpr > flow.cfg.mpr_max)
        error(flow, $sformatf("%s: MPR %0d outside 1 to %0d", what, sack.mpr, flow.cfg.mpr_max));
      if (sack.imm_limit != 16'(1 << flow.cfg.imm_ring_log2))
        error(flow, $sformatf("%s: WriteIMM limit, expected %0d", what, 1 << flow.cfg.imm_ring_log2
              ));

      if (cum > flow.rsp_last_cum) flow.rsp_last_cum = cum;
      if (placed > flow.rsp_last_placed) flow.rsp_last_placed = placed;
      if (newest && sack.mpr > flow.rsp_advertised) flow.mpr_grants++;
      if (newest && sack.mpr < flow.rsp_advertised) begin
        flow.mpr_shrinks++;
        if (flow.next_new > block_start(flow, cum) + BlockSize * sack.mpr) flow.shrinks_past_edge++;
      end
      if (newest) flow.rsp_advertised = sack.mpr;
      if (newest && sack.mpr >= 1 && sack.mpr <= MaxMprBlocks) begin
        flow.rsp_mpr = sack.mpr;
        if (block_start(flow, cum) + BlockSize * sack.mpr > flow.rsp_edge)
          flow.rsp_edge = block_start(flow, cum) + BlockSize * sack.mpr;
      end
    endfunction

    // SACKs of one QP may leave on different planes and pass each other at
    // the ports, so the sequence numbers are checked as a set: each seen
    // once, none missing for long, and the PSNs never lower in a later one.
    // Returns whether this SACK is the newest so far.
    local function bit check_sack_order(lug_ref_flow flow, lug_ref_sack sack, longint cum,
                                        longint placed);
      lug_ref_sack_record record = new();
      string what = sack.text();
      bit newest = 1;
      record.cum = cum;
      record.placed = placed;
      begin
        bit [15:0] step = sack.seq - flow.rsp_last_seq;
        record.number = flow.rsp_top_seq + longint'($signed(step));
        if (record.number > flow.rsp_top_seq) begin
          for (longint missing = flow.rsp_top_seq + 1; missing < record.number; missing++)
          flow.rsp_seq_holes[missing] = 1;
        end else begin
          newest = 0;
          if (!flow.rsp_seq_holes.exists(record.number))
            error(flow, $sformatf("%s: sequence number seen before", what));
          flow.rsp_seq_holes.delete(record.number);
        end
      end
      foreach (flow.rsp_recent[index]) begin
        lug_ref_sack_record other = flow.rsp_recent[index];
        if (other.number < record.number && (other.cum > cum || other.placed > placed))
          error(flow, $sformatf(
                "%s: cumulative ack or placed-through PSN below that of sequence number %0d",
                what,
                16'(other.number)
                ));
        if (other.number > record.number && (other.cum < cum || other.placed < placed))
          error(flow, $sformatf(
                "%s: cumulative ack or placed-through PSN above that of sequence number %0d",
                what,
                16'(other.number)
                ));
      end
      flow.rsp_recent.push_back(record);
      if (flow.rsp_recent.size() > RecentSacks) void'(flow.rsp_recent.pop_front());
      if (newest) begin
        flow.rsp_top_seq  = record.number;
        flow.rsp_last_seq = sack.seq;
      end
      begin
        longint missing;
        while (flow.rsp_seq_holes.first(
            missing
        ) && missing < flow.rsp_top_seq - RecentSacks) begin
          if (!link_down_seen)
            error(flow, $sformatf("SACK sequence number %0d never sent", 16'(missing)));
          flow.rsp_seq_holes.delete(missing);
        end
      end
      return newest;
    endfunction

    // responder: a NACK seen at the responder's transmit port
    function void check_nack(lug_ref_flow flow, lug_ref_nack nack);
      longint number = sequence_of(flow, nack.psn, flow.rsp_cum);
      longint key = number * 16 + nack.attempt;
      string  what = nack.text();
      if (nack.dest_qpn != flow.cfg.requester_qpn) error(flow, {what, ": destination QP"});
      case (nack.reason)
        ReasonTrimmed: begin
          if (!flow.trimmed_arrivals.exists(key)) error(flow, {what, ": no trimmed arrival"});
          else begin
            flow.trimmed_arrivals[key]--;
            if (flow.trimmed_arrivals[key] == 0) flow.trimmed_arrivals.delete(key);
          end
        end
        ReasonResource: begin
          if (!flow.arrivals.exists(number)) error(flow, {what, ": no arrival"});
          else if (flow.outcomes.exists(key)) refuse(flow, number, key);
        end
        ReasonAccess:
        if (!flow.access_arrivals.exists(number)) error(flow, {what, ": no access violation"});
        ReasonRemote: begin
          if (!flow.arrivals.exists(number)) error(flow, {what, ": no arrival"});
          if (!flow.rsp_error || number < flow.rsp_failed) flow.rsp_failed = number;
          flow.rsp_error = 1;
        end
        default: error(flow, {what, ": unknown reason"});
      endcase
    endfunction

    // The buffer check comes ahead of every other, so a resource NACK can
    // refuse an arrival that was taken as a duplicate or as new. Either is
    // undone, and for a new one below the cumulative ack the ack goes back to
    // it, with the WriteIMM completions it had passed.
    function void refuse(lug_ref_flow flow, longint number, longint key);
      arrival_e outcome = flow.outcomes[key];
      flow.outcomes.delete(key);
      if (outcome == ArrivalDuplicate) begin
        flow.duplicates--;
        return;
      end
      if (outcome != ArrivalNew) return;

      flow.new_arrivals--;
      if (number >= flow.rsp_cum) begin
        flow.received.delete(number);
        if (flow.imm_last.exists(number)) flow.imm_last.delete(number);
        return;
      end

      while (flow.responder_ranges.size() != 0 &&
             flow.responder_ranges[$].last_number >= number) begin
        lug_ref_rsp_msg msg = flow.responder_ranges.pop_back();
        void'(flow.responder_cqes.pop_back());
        flow.rsp_msgs[msg.imm_msn] = msg;
        flow.rsp_next_msn = msg.imm_msn;
        if (msg.last_number != number) flow.imm_last[msg.last_number] = msg;
      end
      for (longint passed = number + 1; passed < flow.rsp_cum; passed++)
        flow.received[passed] = 1;
      flow.rsp_cum = number;
    endfunction

    // responder, active: placement caught up to the given sequence number
    function void place_through(lug_ref_flow flow, longint number);
      if (number > flow.rsp_placed && number <= flow.rsp_cum) flow.rsp_placed = number;
    endfunction

    // responder, active: the SACK it would send now
    function lug_ref_sack make_sack(lug_ref_flow flow);
      lug_ref_sack sack = new();
      sack.dest_qpn = flow.cfg.requester_qpn;
      sack.cum_ack = psn_of(flow, flow.rsp_cum);
      sack.placed = psn_of(flow, flow.rsp_placed);
      sack.mpr = 8'(flow.rsp_mpr);
      sack.base = psn_of(flow, flow.rsp_cum);
      for (int bit_index = 0; bit_index < 64; bit_index++)
      sack.bitmap[bit_index] = flow.received.exists(flow.rsp_cum + bit_index);
      sack.imm_limit = 16'(1 << flow.cfg.imm_ring_log2);
      sack.seq = flow.rsp_seq;
      flow.rsp_seq++;
      return sack;
    endfunction

    function lug_ref_nack make_nack(lug_ref_flow flow, lug_ref_packet packet, bit [3:0] reason);
      lug_ref_nack nack = new();
      nack.dest_qpn = flow.cfg.requester_qpn;
      nack.psn = packet.psn;
      nack.reason = reason;
      nack.attempt = packet.attempt;
      nack.reflected_ev = packet.ev;
      return nack;
    endfunction

    // trimmed arrivals still waiting for their NACK
    function int unanswered_trims(lug_ref_flow flow);
      int count = 0;
      foreach (flow.trimmed_arrivals[key]) count += flow.trimmed_arrivals[key];
      return count;
    endfunction
  endclass

endpackage
