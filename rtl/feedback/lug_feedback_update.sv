`include "lug_assert.svh"

module lug_feedback_update
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_feedback_pkg::*;
(
    input logic           valid_i,
    input fb_op_t         op_i,
    input fb_row_t        row_i,
    input logic           dirty_i,
    input logic    [ 7:0] pkt_thresh_i,
    input logic    [15:0] byte_thresh_kb_i,
    input logic    [15:0] timeout_i,

    // per-QP counters written by the configuration bus
    input logic        stats_write_i,
    input logic [63:0] stats_wdata_i,

    output logic    row_we_o,
    output fb_row_t row_o,

    output logic    sack_o,
    output fb_job_t job_o,
    output fb_take_t take_o,
    output logic    nack_o,

    output logic flags_we_o,
    output logic dirty_o,

    output logic [NumFbTotals-1:0] count_o
);

  // counters with the arrival folded in
  logic is_data;
  logic [16:0] pkt_sum;
  logic [16:0] ecn_sum;
  logic [32:0] byte_sum;
  logic [15:0] pkt_new;
  logic [15:0] ecn_new;
  logic [31:0] bytes_new;
  logic [31:0] byte_limit;
  logic over_pkt;
  logic over_byte;
  logic reflect;
  logic marked_new;

  assign is_data = op_i.arr.kind == ArrNew || op_i.arr.kind == ArrDup;
  assign pkt_sum = {1'b0, row_i.pkt_count} + 17'd1;
  assign ecn_sum = {1'b0, row_i.ecn_count} + 17'(op_i.arr.ecn_ce);
  assign byte_sum = {1'b0, row_i.byte_count} + 33'(op_i.arr.len);
  assign pkt_new = pkt_sum[16] ? '1 : pkt_sum[15:0];
  assign ecn_new = ecn_sum[16] ? '1 : ecn_sum[15:0];
  assign bytes_new = byte_sum[32] ? '1 : byte_sum[31:0];
  assign byte_limit = {6'd0, byte_thresh_kb_i, 10'd0};
  // Counts run on until the SACK frame takes them, so a threshold triggers
  // when the count crosses it rather than while the count lies above it.
  assign over_pkt = pkt_thresh_i != '0 && pkt_new >= 16'(pkt_thresh_i) &&
      row_i.pkt_count < 16'(pkt_thresh_i);
  assign over_byte = byte_thresh_kb_i != '0 && bytes_new >= byte_limit &&
      row_i.byte_count < byte_limit;

  // a marked arrival replaces any reflected one, an unmarked one only an unmarked one
  assign reflect = op_i.arr.ecn_ce || !row_i.marked;
  assign marked_new = (op_i.kind == FopArr && is_data) ? row_i.marked || op_i.arr.ecn_ce :
      row_i.marked;

  // decisions
  fb_row_t next;
  logic change;
  logic quiet;

  assign quiet = !row_i.ready && (op_i.kind == FopArr || op_i.kind == FopProbe ||
                                  (op_i.kind == FopMore && op_i.follow != '0));

  always_comb begin
    next = row_i;
    row_we_o = 1'b0;
    sack_o = 1'b0;
    nack_o = 1'b0;
    change = 1'b0;
    flags_we_o = 1'b0;
    dirty_o = dirty_i;
    count_o = '0;

    if (valid_i) begin
      case (op_i.kind)
        FopArr: begin
          row_we_o = 1'b1;
          if (is_data) begin
            next.pkt_count = pkt_new;
            next.ecn_count = ecn_new;
            next.marked = marked_new;
            if (reflect) begin
              next.ev   = op_i.arr.ev;
              next.path = op_i.arr.path;
            end
            next.tx_ts = op_i.arr.tx_ts;
            next.arrival_ts = op_i.arr.arrival_ts;
            next.seen = 1'b1;
          end
          case (op_i.arr.kind)
            ArrNew: begin
              count_o[FbTotNew] = 1'b1;
              next.byte_count = bytes_new;
              next.rx_bytes = row_i.rx_bytes + 32'(op_i.arr.len);
              change = 1'b1;
              count_o[FbTrigHole] = op_i.arr.hole;
              if (over_pkt) begin
                sack_o = 1'b1;
                count_o[FbTrigPkt] = 1'b1;
              end else if (over_byte) begin
                sack_o = 1'b1;
                count_o[FbTrigByte] = 1'b1;
              end
            end
            ArrDup: begin
              count_o[FbTotDup] = 1'b1;
              count_o[FbTrigDup] = 1'b1;
              sack_o = 1'b1;
            end
            ArrNack: begin
              count_o[FbTotNackArr] = 1'b1;
              count_o[FbTotNack] = 1'b1;
              nack_o = 1'b1;
              next.nacks = row_i.nacks + 32'd1;
            end
            ArrMprChg: begin
              count_o[FbTotMpr] = 1'b1;
              count_o[FbTrigMpr] = 1'b1;
              sack_o = 1'b1;
            end
            default: begin
              count_o[FbTotPlaced] = 1'b1;
              change = 1'b1;
            end
          endcase
        end

        // blocks still pending after a SACK are reported by the coalescing
        // rules, or at once while a probe's answer lasts
        FopMore: begin
          if (op_i.follow != '0) begin
            row_we_o = 1'b1;
            sack_o = 1'b1;
            count_o[FbTrigProbe] = 1'b1;
          end else begin
            change = 1'b1;
          end
        end

        FopProbe: begin
          row_we_o = 1'b1;
          sack_o = 1'b1;
          count_o[FbTrigProbe] = 1'b1;
        end

        // the frame reports every change up to its snapshot
        FopFrame: begin
          row_we_o = 1'b1;
          next.pkt_count = '0;
          next.ecn_count = '0;
          next.byte_count = '0;
          next.marked = 1'b0;
          flags_we_o = 1'b1;
          dirty_o = 1'b0;
        end

        // a QP found clean left the timer list after this operation issued
        FopTimeout: begin
          if (dirty_i && !row_i.ready) begin
            flags_we_o = 1'b1;
            dirty_o = 1'b0;
          end else if (dirty_i) begin
            row_we_o = 1'b1;
            sack_o = 1'b1;
            count_o[FbTrigTimeout] = 1'b1;
          end
        end

        FopQp: begin
          row_we_o = 1'b1;
          flags_we_o = 1'b1;
          dirty_o = 1'b0;
          if (op_i.qp_state == QpReady) begin
            next = '0;
            next.ready = 1'b1;
          end else begin
            next.ready = 1'b0;
          end
        end

        FopCfg: begin
          if (stats_write_i) begin
            row_we_o   = 1'b1;
            next.sacks = stats_wdata_i[31:0];
            next.nacks = stats_wdata_i[63:32];
          end
        end

        default: begin
        end
      endcase

      // Arrivals, probes and pending blocks that raced the QP's error or reset
      // decide no SACK, because the QP has no connection to report. A NACK
      // still goes out, because a failed placement's NACK can arrive after
      // the error it caused.
      if (quiet) begin
        sack_o = 1'b0;
        change = 1'b0;
        row_we_o = nack_o;
        count_o[FbTrigMpr:FbTrigPkt] = '0;
      end

      // with no coalescing time a change is reported at once
      if (change && !dirty_i && !sack_o && timeout_i == '0 && op_i.kind != FopMore) begin
        sack_o = 1'b1;
        count_o[FbTrigTimeout] = 1'b1;
      end

      // a first unreported change starts the timer
      if (sack_o) begin
        next.sack_seq = row_i.sack_seq + 1'b1;
        next.sacks = row_i.sacks + 32'd1;
        count_o[FbTotSack] = 1'b1;
        flags_we_o = 1'b1;
        dirty_o = 1'b0;
      end else if (change && !dirty_i) begin
        flags_we_o = 1'b1;
        dirty_o = 1'b1;
      end
    end
  end

  assign row_o = next;

  logic [FollowW-1:0] follow_next;

  always_comb begin
    follow_next = '0;
    if (op_i.kind == FopProbe) begin
      follow_next = FollowW'(ProbeFollows);
    end else if (op_i.kind == FopMore && op_i.follow != '0) begin
      follow_next = op_i.follow - 1'b1;
    end
  end

  assign job_o = '{
          qp: op_i.qp,
          probe: op_i.kind == FopProbe,
          follow: follow_next,
          sack_seq: row_i.sack_seq
      };

  assign take_o = '{
          ecn_count: row_i.ecn_count,
          pkt_count: row_i.pkt_count,
          rx_bytes: row_i.rx_bytes,
          seen: row_i.seen,
          marked: row_i.marked,
          path: row_i.path,
          ev: row_i.ev,
          tx_ts: row_i.tx_ts,
          arrival_ts: row_i.arrival_ts
      };

  `LUG_ASSERT_COMB(sack_or_nack, $isunknown({valid_i, op_i}) || !(sack_o && nack_o))

endmodule
