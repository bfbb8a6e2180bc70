`include "lug_formal.svh"

// Bound into lug_fifo and lug_fifo_ram. One pushed word at a time is
// tracked by its sequence number; the pop with that number must return it.
// The solver chooses the tracked push freely, so every word is covered; the
// simulator draws it at random. OfferLatency is how many cycles a held word
// may wait before pop_valid_o shows it.
module lug_fifo_props #(
    parameter  int unsigned Depth        = 4,
    parameter  int unsigned Width        = 32,
    parameter  int unsigned OfferLatency = 0,
    localparam int unsigned CountW       = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clr_i,
    input logic              push_valid_i,
    input logic              push_ready_o,
    input logic [ Width-1:0] push_data_i,
    input logic              pop_valid_o,
    input logic              pop_ready_i,
    input logic [ Width-1:0] pop_data_o,
    input logic [CountW-1:0] count_o
);

  localparam int unsigned SeqW = CountW + 1;
  localparam logic [SeqW-1:0] Capacity = SeqW'(Depth);

  logic push;
  logic pop;
  logic [SeqW-1:0] pushed_q;
  logic [SeqW-1:0] popped_q;
  logic [SeqW-1:0] held;
  logic tracking_q;
  logic [SeqW-1:0] track_seq_q;
  logic [Width-1:0] track_data_q;
  logic track_pick;
  logic track_pop;
  logic started_q;
  logic [1:0] unoffered_q;

  // free choice of the tracked push
`ifndef FORMAL
  always_ff @(negedge clk_i) begin
    track_pick <= $urandom_range(3) == 0;
  end
`endif

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign held = pushed_q - popped_q;
  assign track_pop = pop && tracking_q && popped_q == track_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q   <= '0;
      popped_q   <= '0;
      tracking_q <= 1'b0;
    end else if (clr_i) begin
      pushed_q   <= '0;
      popped_q   <= '0;
      tracking_q <= 1'b0;
    end else begin
      pushed_q <= pushed_q + SeqW'(push);
      popped_q <= popped_q + SeqW'(pop);
      if (track_pop) begin
        tracking_q <= 1'b0;
      end else if (push && !tracking_q && track_pick) begin
        tracking_q <= 1'b1;
      end
    end
  end

  // push_ready_o is registered, so it rises one cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unoffered_q <= '0;
    end else if (clr_i || pop_valid_o || held == '0) begin
      unoffered_q <= '0;
    end else if (unoffered_q != '1) begin
      unoffered_q <= unoffered_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && !tracking_q) begin
      track_seq_q  <= pushed_q;
      track_data_q <= push_data_i;
    end
  end

  // order and content
  `LUG_PROP_ASSERT(fifo_tracked_word, !track_pop || pop_data_o == track_data_q)
  `LUG_PROP_ASSERT(fifo_tracked_inside, !tracking_q || SeqW'(track_seq_q - popped_q) < held)

  // occupancy
  `LUG_PROP_ASSERT(fifo_count_matches, SeqW'(count_o) == held)
  `LUG_PROP_ASSERT(fifo_within_depth, held <= Capacity)
  `LUG_PROP_ASSERT(fifo_offers_only_held, !pop_valid_o || (!clr_i && held != '0))
  `LUG_PROP_ASSERT(fifo_offers_held_word,
                   pop_valid_o || clr_i || held == '0 || 32'(unoffered_q) + 1 <= OfferLatency)
  `LUG_PROP_ASSERT(fifo_no_overflow, !push_ready_o || held != Capacity)
  `LUG_PROP_ASSERT(fifo_takes_when_room, !started_q || push_ready_o == (!clr_i && held != Capacity))

endmodule
