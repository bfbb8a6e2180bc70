`include "lug_assert.svh"

module lug_sched_stats
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               data_i,
    input logic [PktLenW-1:0] data_len_i,
    input logic               retx_i,
    input logic               pin_i,
    input logic               ctrl_i,
    input logic               release_i,
    input logic               release_drop_i,
    input logic               err_i,
    input logic               retx_drop_i,
    input logic               retx_stale_i,
    input logic               retx_no_path_i,

    output sched_stats_t stats_o
);

  // events are counted a cycle after the commit, to keep the adders off its decision
  typedef struct packed {
    logic data;
    logic retx;
    logic pin;
    logic ctrl;
    logic release_ok;
    logic release_drop;
    logic err;
    logic retx_drop;
    logic retx_stale;
    logic retx_no_path;
  } count_t;

  count_t count_d;
  sched_stats_t stats_q;
  count_t count_q;
  logic [PktLenW-1:0] count_len_q;

  assign count_d = '{
          data: data_i,
          retx: retx_i,
          pin: pin_i,
          ctrl: ctrl_i,
          release_ok: release_i,
          release_drop: release_drop_i,
          err: err_i,
          retx_drop: retx_drop_i,
          retx_stale: retx_stale_i,
          retx_no_path: retx_no_path_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    count_len_q <= data_len_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_q <= '0;
    end else begin
      if (count_q.data) begin
        stats_q.data_pkts  <= stats_q.data_pkts + 1'b1;
        stats_q.data_bytes <= stats_q.data_bytes + 48'(count_len_q);
      end
      if (count_q.retx) begin
        stats_q.retx_pkts <= stats_q.retx_pkts + 1'b1;
      end
      if (count_q.pin) begin
        stats_q.resident_retx <= stats_q.resident_retx + 1'b1;
      end
      if (count_q.ctrl) begin
        stats_q.ctrl_frames <= stats_q.ctrl_frames + 1'b1;
      end
      if (count_q.release_ok) begin
        stats_q.releases <= stats_q.releases + 1'b1;
      end
      if (count_q.release_drop) begin
        stats_q.releases_dropped <= stats_q.releases_dropped + 1'b1;
      end
      if (count_q.err) begin
        stats_q.err_markers <= stats_q.err_markers + 1'b1;
      end
      if (count_q.retx_drop) begin
        stats_q.retx_dropped <= stats_q.retx_dropped + 1'b1;
      end
      if (count_q.retx_stale) begin
        stats_q.retx_stale <= stats_q.retx_stale + 1'b1;
      end
      if (count_q.retx_no_path) begin
        stats_q.retx_no_path <= stats_q.retx_no_path + 1'b1;
      end
    end
  end

  assign stats_o = stats_q;

  `LUG_ASSERT(one_command_kind, !(data_i && retx_i))
  `LUG_ASSERT(one_drop_reason, !(retx_drop_i && retx_stale_i))
  `LUG_ASSERT(no_path_is_retx, !retx_no_path_i || retx_i)

endmodule
