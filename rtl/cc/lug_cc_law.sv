`include "lug_assert.svh"

module lug_cc_law
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_cc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the operation in each of stages 1 to 4, and the row and profile read for stage 1
    /* verilator lint_off UNUSEDSIGNAL */
    input cc_op_t      [4:1] ops_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input cc_row_t           row_i,
    input cc_profile_t       prof_i,

    output cc_row_t               s5_row_o,
    output logic    [       15:0] s5_min_kb_o,
    output logic    [       15:0] s5_max_kb_o,
    output logic    [       15:0] s5_init_kb_o,
    output logic                  s5_pace_enable_o,
    output logic    [WindowW-1:0] s5_in_flight_o,
    output logic    [   RttW-1:0] s5_srtt_o,
    output logic    [   RttW-1:0] s5_min_rtt_o,
    output logic    [WindowW-1:0] s5_window_o,
    output logic                  s5_decreased_o,
    output logic                  s5_increased_o,
    output logic    [    TsW-1:0] s5_next_send_o
);

  localparam logic [19:0] PaceBytesMax = '1;

  // the profile rides along the stages, and synthesis drops the fields a stage does not read
  cc_row_t row1;
  cc_profile_t prof1;

  assign row1  = row_i;
  assign prof1 = prof_i;

  // stage 1: state update and normalization
  logic [RttW-1:0] rtt1;
  cc_row_t s2_row_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cc_profile_t s2_prof_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WindowW-1:0] s2_in_flight_q;
  logic [RttW-1:0] s2_srtt_q;
  logic [RttW-1:0] s2_min_rtt_q;
  cc_norm_t s2_pkt_norm_q;
  cc_norm_t s2_target_norm_q;
  cc_norm_t s2_window_norm_q;
  logic [FracW-1:0] s2_bp_frac_q;
  logic [19:0] s2_pace_bytes_q;
  logic [15:0] target1;
  logic [15:0] bp_product1;

  // one carry chain each, with the borrow or carry saturating the result
  logic [WindowW:0] freed1;
  logic [WindowW:0] grown1;

  assign freed1 = {1'b0, row1.in_flight} - {1'b0, ops_i[1].ack.acked_bytes};
  assign grown1 = {1'b0, row1.in_flight} + {1'b0, ops_i[1].bytes};
  assign rtt1 = (ops_i[1].ack.rtt >= TsW'(1 << RttW)) ? '1 : RttW'(ops_i[1].ack.rtt);
  assign target1 = (prof1.target_delay == '0) ? 16'd1 : prof1.target_delay;
  assign bp_product1 = prof1.bp_penalty * ops_i[1].ack.bp_level;

  always_ff @(posedge clk_i) begin
    s2_row_q <= row1;
    s2_prof_q <= prof1;
    s2_prof_q.target_delay <= target1;
    case (ops_i[1].kind)
      CcOpAck: begin
        s2_in_flight_q <= freed1[WindowW] ? '0 : freed1[WindowW-1:0];
      end
      CcOpCmd: begin
        s2_in_flight_q <= grown1[WindowW] ? '1 : grown1[WindowW-1:0];
      end
      default: s2_in_flight_q <= row1.in_flight;
    endcase
    if (ops_i[1].kind == CcOpAck && ops_i[1].ack.rtt_valid) begin
      s2_min_rtt_q <= (row1.min_rtt == '0 || rtt1 < row1.min_rtt) ? rtt1 : row1.min_rtt;
      s2_srtt_q <= (row1.srtt == '0) ? rtt1 : RttW'($signed(
          {1'b0, row1.srtt}
      ) + ($signed(
          {1'b0, rtt1} - {1'b0, row1.srtt}
      ) >>> 3));
    end else begin
      s2_min_rtt_q <= row1.min_rtt;
      s2_srtt_q <= row1.srtt;
    end
    s2_pkt_norm_q <= cc_normalize(32'(ops_i[1].ack.pkt_count));
    s2_target_norm_q <= cc_normalize(32'(target1));
    s2_window_norm_q <= cc_normalize((row1.window == '0) ? 32'd1 : row1.window);
    s2_bp_frac_q <= (bp_product1 > 16'd256) ? FracW'(256) : FracW'(bp_product1);
    s2_pace_bytes_q <= (ops_i[1].bytes > WindowW'(PaceBytesMax)) ? PaceBytesMax :
        20'(ops_i[1].bytes);
  end

  // stage 2: reciprocals and first products
  logic [RecipW-1:0] pkt_recip;
  logic [RecipW-1:0] target_recip;
  logic [RecipW-1:0] window_recip;
  logic [RttW-1:0] queue_delay2;
  cc_row_t s3_row_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cc_profile_t s3_prof_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WindowW-1:0] s3_in_flight_q;
  logic [RttW-1:0] s3_srtt_q;
  logic [RttW-1:0] s3_min_rtt_q;
  logic [RttW-1:0] s3_queue_delay_q;
  logic [RttW-1:0] s3_excess_q;
  logic [47:0] s3_ai_product_q;
  logic [43:0] s3_pace_product_q;
  logic [39:0] s3_window_md_q;
  logic [RecipW-1:0] s3_pkt_recip_q;
  logic [RecipW-1:0] s3_target_recip_q;
  logic [RecipW-1:0] s3_window_recip_q;
  logic [ExpW-1:0] s3_pkt_exp_q;
  logic [ExpW-1:0] s3_target_exp_q;
  logic [ExpW-1:0] s3_window_exp_q;
  logic [FracW-1:0] s3_bp_frac_q;
  logic s3_can_decrease_q;

  lug_cc_recip u_pkt_recip (
      .index_i(s2_pkt_norm_q.index),
      .recip_o(pkt_recip)
  );

  lug_cc_recip u_target_recip (
      .index_i(s2_target_norm_q.index),
      .recip_o(target_recip)
  );

  lug_cc_recip u_window_recip (
      .index_i(s2_window_norm_q.index),
      .recip_o(window_recip)
  );

  assign queue_delay2 = (s2_srtt_q > s2_min_rtt_q) ? s2_srtt_q - s2_min_rtt_q : '0;

  always_ff @(posedge clk_i) begin
    s3_row_q <= s2_row_q;
    s3_prof_q <= s2_prof_q;
    s3_in_flight_q <= s2_in_flight_q;
    s3_srtt_q <= s2_srtt_q;
    s3_min_rtt_q <= s2_min_rtt_q;
    s3_queue_delay_q <= queue_delay2;
    s3_excess_q <= (queue_delay2 > RttW'(s2_prof_q.target_delay)) ?
        queue_delay2 - RttW'(s2_prof_q.target_delay) : '0;
    s3_ai_product_q <= s2_prof_q.ai_step * ops_i[2].ack.acked_bytes;
    s3_pace_product_q <= 44'(s2_pace_bytes_q) * 44'(s2_srtt_q);
    s3_window_md_q <= s2_row_q.window * s2_prof_q.md_factor;
    s3_pkt_recip_q <= pkt_recip;
    s3_target_recip_q <= target_recip;
    s3_window_recip_q <= window_recip;
    s3_pkt_exp_q <= s2_pkt_norm_q.exponent;
    s3_target_exp_q <= s2_target_norm_q.exponent;
    s3_window_exp_q <= s2_window_norm_q.exponent;
    s3_bp_frac_q <= s2_bp_frac_q;
    s3_can_decrease_q <= ops_i[2].now - s2_row_q.last_decrease >= TsW'(s2_srtt_q);
  end

  // stage 3: fractions and increments
  logic [26:0] ecn_product3;
  logic [34:0] excess_product3;
  logic [FracW-1:0] ecn_frac3;
  logic [FracW-1:0] delay_frac3;
  cc_row_t s4_row_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cc_profile_t s4_prof_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WindowW-1:0] s4_in_flight_q;
  logic [RttW-1:0] s4_srtt_q;
  logic [RttW-1:0] s4_min_rtt_q;
  logic [RttW-1:0] s4_queue_delay_q;
  logic [39:0] s4_window_md_q;
  logic [FracW-1:0] s4_ecn_frac_q;
  logic [FracW-1:0] s4_delay_frac_q;
  logic [FracW-1:0] s4_bp_frac_q;
  logic [58:0] s4_increase_product_q;
  logic [54:0] s4_interval_product_q;
  logic [ExpW-1:0] s4_window_exp_q;
  logic [40:0] s4_bp_cut_q;
  logic s4_can_decrease_q;
  logic [TsW-1:0] s4_pace_base_q;

  assign ecn_product3 = ops_i[3].ack.ecn_count * s3_pkt_recip_q;
  assign excess_product3 = s3_excess_q * s3_target_recip_q;
  assign ecn_frac3 = (ops_i[3].ack.pkt_count == '0) ? '0 :
      ((ecn_product3 >> (s3_pkt_exp_q + 2)) > 27'd256) ? FracW'(256) :
      FracW'(ecn_product3 >> (s3_pkt_exp_q + 2));
  assign delay_frac3 = ((excess_product3 >> (s3_target_exp_q + 2)) > 35'd256) ?
      FracW'(256) : FracW'(excess_product3 >> (s3_target_exp_q + 2));

  always_ff @(posedge clk_i) begin
    s4_row_q <= s3_row_q;
    s4_prof_q <= s3_prof_q;
    s4_in_flight_q <= s3_in_flight_q;
    s4_srtt_q <= s3_srtt_q;
    s4_min_rtt_q <= s3_min_rtt_q;
    s4_queue_delay_q <= s3_queue_delay_q;
    s4_window_md_q <= s3_window_md_q;
    s4_ecn_frac_q <= ecn_frac3;
    s4_delay_frac_q <= delay_frac3;
    s4_bp_frac_q <= s3_bp_frac_q;
    // products here, their shifts in the next stage
    s4_increase_product_q <= 59'(s3_ai_product_q) * s3_window_recip_q;
    s4_interval_product_q <= 55'(s3_pace_product_q) * s3_window_recip_q;
    s4_window_exp_q <= s3_window_exp_q;
    s4_bp_cut_q <= (s3_row_q.window * s3_bp_frac_q) >> 8;
    s4_can_decrease_q <= s3_can_decrease_q;
    // the later of the next send time and now, chosen a stage early since neither changes
    s4_pace_base_q <= psn_like_later(
        s3_row_q.next_send, ops_i[3].now
    ) ? s3_row_q.next_send : ops_i[3].now;
  end

  // stage 4: the window law
  logic [58:0] increase4;
  logic [54:0] interval4;
  logic [FracW-1:0] frac4;
  logic [48:0] md_cut4;
  logic [49:0] cut4;
  logic decrease4;
  logic grow4;
  logic [TsW-1:0] pace_base4;
  // stage 5 registers
  cc_row_t s5_row_q;
  logic [15:0] s5_min_kb_q;
  logic [15:0] s5_max_kb_q;
  logic [15:0] s5_init_kb_q;
  logic s5_pace_enable_q;
  logic [WindowW-1:0] s5_in_flight_q;
  logic [RttW-1:0] s5_srtt_q;
  logic [RttW-1:0] s5_min_rtt_q;
  logic [WindowW-1:0] s5_window_q;
  logic s5_decreased_q;
  logic s5_increased_q;
  logic [TsW-1:0] s5_next_send_q;

  assign increase4 = s4_increase_product_q >> (s4_window_exp_q + 10);
  assign interval4 = s4_interval_product_q >> (s4_window_exp_q + 10);
  assign frac4 = (s4_ecn_frac_q > s4_delay_frac_q) ? s4_ecn_frac_q : s4_delay_frac_q;
  assign md_cut4 = (s4_window_md_q * frac4) >> 16;
  assign cut4 = 50'(md_cut4) + 50'(s4_bp_cut_q);
  assign decrease4 = frac4 != '0 || s4_bp_frac_q != '0;
  assign grow4 = !decrease4 && ops_i[4].ack.ecn_count == '0 &&
      s4_queue_delay_q < RttW'(s4_prof_q.target_delay);
  assign pace_base4 = s4_pace_base_q;

  always_ff @(posedge clk_i) begin
    s5_row_q <= s4_row_q;
    s5_min_kb_q <= s4_prof_q.min_window_kb;
    s5_max_kb_q <= s4_prof_q.max_window_kb;
    s5_init_kb_q <= s4_prof_q.init_window_kb;
    s5_pace_enable_q <= s4_prof_q.pace_enable;
    s5_in_flight_q <= s4_in_flight_q;
    s5_srtt_q <= s4_srtt_q;
    s5_min_rtt_q <= s4_min_rtt_q;
    s5_decreased_q <= 1'b0;
    s5_increased_q <= 1'b0;
    s5_window_q <= s4_row_q.window;
    if (ops_i[4].kind == CcOpAck) begin
      if (decrease4 && s4_can_decrease_q) begin
        s5_window_q <= (cut4 >= 50'(s4_row_q.window)) ? '0 : s4_row_q.window - WindowW'(cut4);
        s5_decreased_q <= 1'b1;
      end else if (grow4) begin
        s5_window_q <= (59'(s4_row_q.window) + increase4 > 59'({WindowW{1'b1}})) ? '1 :
            s4_row_q.window + WindowW'(increase4);
        s5_increased_q <= 1'b1;
      end
    end
    s5_next_send_q <= pace_base4 + ((interval4 > 55'({TsW{1'b1}} >> 1)) ? ({TsW{1'b1}} >> 1) :
                                    TsW'(interval4));
  end



  assign s5_row_o = s5_row_q;
  assign s5_min_kb_o = s5_min_kb_q;
  assign s5_max_kb_o = s5_max_kb_q;
  assign s5_init_kb_o = s5_init_kb_q;
  assign s5_pace_enable_o = s5_pace_enable_q;
  assign s5_in_flight_o = s5_in_flight_q;
  assign s5_srtt_o = s5_srtt_q;
  assign s5_min_rtt_o = s5_min_rtt_q;
  assign s5_window_o = s5_window_q;
  assign s5_decreased_o = s5_decreased_q;
  assign s5_increased_o = s5_increased_q;
  assign s5_next_send_o = s5_next_send_q;

  `LUG_ASSERT(one_window_change, !(s5_decreased_q && s5_increased_q))

endmodule
