`include "lug_assert.svh"

module lug_tracker_ift
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entry allocation, and up to two frees per cycle
    output logic                      alloc_valid_o,
    output logic [IftW-1:0]           alloc_ift_o,
    output logic                      alloc_fresh_o,
    input  logic                      alloc_i,
    input  logic [     1:0]           free_i,
    input  logic [     1:0][IftW-1:0] free_ift_i,
    output logic [    15:0]           used_o,

    // live bits, set by the commit and cleared by the free
    input  logic                      live_set_i,
    input  logic [IftW-1:0]           live_set_ift_i,
    input  logic [     1:0][IftW-1:0] engine_ift_i,
    output logic [     1:0]           engine_live_o,
    input  logic [IftW-1:0]           wheel_ift_i,
    output logic                      wheel_live_o,

    // generation and PSN of each allocation, for the scheduler's read port
    input  logic       [IftGenW-1:0] state_gen_i,
    input  logic       [   PsnW-1:0] state_psn_i,
    input  logic                     rd_en_i,
    input  logic       [   IftW-1:0] rd_idx_i,
    output ift_state_t               rd_o,

    // entry fields, read in E1 and delivered in E2
    input  logic                   re_i,
    input  logic                   static_re_i,
    input  logic        [IftW-1:0] raddr_i,
    output ift_dyn_t               dyn_rdata_o,
    output ift_static_t            static_rdata_o,
    input  logic                   dyn_we_i,
    input  logic        [IftW-1:0] dyn_waddr_i,
    input  ift_dyn_t               dyn_wdata_i,
    input  logic                   static_we_i,
    input  logic        [IftW-1:0] static_waddr_i,
    input  ift_static_t            static_wdata_i
);

  localparam int unsigned CountW = $clog2(IftEntries + 1);
  localparam int unsigned PairDepth = IftEntries / 2;

  // Freed entries are packed into pairs, so the free list takes two frees a
  // cycle with one push. An odd entry waits in the hold register and a popped
  // pair's second entry in the spare register, and both can be allocated.
  logic [CountW-1:0] fresh_q;
  logic fresh_left;
  logic pair_valid;
  logic pair_pop;
  logic [1:0][IftW-1:0] pair_head;
  logic pair_push;
  logic [1:0][IftW-1:0] pair_push_data;
  logic pair_push_ready;
  logic [$clog2(PairDepth+1)-1:0] pair_count;
  logic spare_valid_q;
  logic [IftW-1:0] spare_q;
  logic hold_valid_q;
  logic hold_valid_d;
  logic [IftW-1:0] hold_q;
  logic [IftW-1:0] hold_d;
  logic take_spare;
  logic take_pair;
  logic take_fresh;
  logic take_hold;
  logic hold_left;
  logic [IftW-1:0] first_free;
  logic [IftW-1:0] second_free;
  logic [1:0] free_count;
  logic [15:0] used_q;
  logic [IftEntries-1:0] live_q;

  assign fresh_left = fresh_q != CountW'(IftEntries);
  assign alloc_valid_o = spare_valid_q || pair_valid || fresh_left || hold_valid_q;
  assign take_spare = alloc_i && spare_valid_q;
  assign take_pair = alloc_i && !spare_valid_q && pair_valid;
  assign take_fresh = alloc_i && !spare_valid_q && !pair_valid && fresh_left;
  assign take_hold = alloc_i && !spare_valid_q && !pair_valid && !fresh_left;
  assign pair_pop = take_pair;
  assign alloc_fresh_o = !spare_valid_q && !pair_valid && fresh_left;
  assign used_o = used_q;

  always_comb begin
    if (spare_valid_q) begin
      alloc_ift_o = spare_q;
    end else if (pair_valid) begin
      alloc_ift_o = pair_head[0];
    end else if (fresh_left) begin
      alloc_ift_o = IftW'(fresh_q);
    end else begin
      alloc_ift_o = hold_q;
    end
  end

  // pair packing
  assign free_count  = 2'(free_i[0]) + 2'(free_i[1]);
  assign first_free  = free_i[0] ? free_ift_i[0] : free_ift_i[1];
  assign second_free = free_ift_i[1];
  assign hold_left   = hold_valid_q && !take_hold;

  always_comb begin
    pair_push = 1'b0;
    pair_push_data = {first_free, hold_q};
    hold_valid_d = hold_left;
    hold_d = hold_q;
    unique case (free_count)
      2'd1: begin
        if (hold_left) begin
          pair_push = 1'b1;
          hold_valid_d = 1'b0;
        end else begin
          hold_valid_d = 1'b1;
          hold_d = first_free;
        end
      end
      2'd2: begin
        pair_push = 1'b1;
        if (hold_left) begin
          hold_d = second_free;
        end else begin
          pair_push_data = {second_free, first_free};
        end
      end
      default: ;
    endcase
  end

  lug_fifo_ram #(
      .Depth(PairDepth),
      .Width(2 * IftW)
  ) u_free_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(pair_push),
      .push_ready_o(pair_push_ready),
      .push_data_i (pair_push_data),
      .pop_valid_o (pair_valid),
      .pop_ready_i (pair_pop),
      .pop_data_o  (pair_head),
      .count_o     (pair_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q       <= '0;
      used_q        <= '0;
      live_q        <= '0;
      spare_valid_q <= 1'b0;
      hold_valid_q  <= 1'b0;
    end else begin
      if (take_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (take_pair) begin
        spare_valid_q <= 1'b1;
      end else if (take_spare) begin
        spare_valid_q <= 1'b0;
      end
      hold_valid_q <= hold_valid_d;
      used_q <= used_q + 16'(alloc_i) - 16'(free_count);
      if (live_set_i) begin
        live_q[live_set_ift_i] <= 1'b1;
      end
      for (int f = 0; f < 2; f++) begin
        if (free_i[f]) begin
          live_q[free_ift_i[f]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_pair) begin
      spare_q <= pair_head[1];
    end
    hold_q <= hold_d;
  end

  assign engine_live_o[0] = live_q[engine_ift_i[0]];
  assign engine_live_o[1] = live_q[engine_ift_i[1]];
  assign wheel_live_o = live_q[wheel_ift_i];

  // Scheduler read port. The answer includes the allocations and frees of the
  // enable's own cycle, which the state array and the live flops show only a
  // cycle later.
  logic rd_live_q;
  logic rd_bypass_q;
  logic [IftGenW+PsnW-1:0] rd_bypass_data_q;
  logic [IftGenW+PsnW-1:0] state_rdata;
  logic rd_live_d;

  always_comb begin
    rd_live_d = live_q[rd_idx_i];
    if (live_set_i && live_set_ift_i == rd_idx_i) begin
      rd_live_d = 1'b1;
    end
    for (int f = 0; f < 2; f++) begin
      if (free_i[f] && free_ift_i[f] == rd_idx_i) begin
        rd_live_d = 1'b0;
      end
    end
  end

  lug_ram_1r1w #(
      .Depth          (IftEntries),
      .Width          (IftGenW + PsnW),
      .RegfileMaxDepth(IftEntries)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (live_set_i),
      .waddr_i(live_set_ift_i),
      .wdata_i({state_gen_i, state_psn_i}),
      .re_i   (rd_en_i),
      .raddr_i(rd_idx_i),
      .rdata_o(state_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_live_q   <= 1'b0;
      rd_bypass_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_live_q   <= rd_live_d;
      rd_bypass_q <= live_set_i && live_set_ift_i == rd_idx_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_bypass_data_q <= {state_gen_i, state_psn_i};
    end
  end

  always_comb begin
    rd_o.live = rd_live_q;
    {rd_o.gen, rd_o.psn} = rd_bypass_q ? rd_bypass_data_q : state_rdata;
  end

  // Dynamic fields are read and written every packet, so they sit in a
  // one-read-one-write array. The write of the cycle a read is made is
  // taken from a one-entry log.
  ift_dyn_t dyn_ram_rdata;
  logic log_valid_q;
  logic [IftW-1:0] log_addr_q;
  ift_dyn_t log_data_q;
  logic [IftW-1:0] rd_addr_q;

  lug_ram_1r1w #(
      .Depth          (IftEntries),
      .Width          ($bits(ift_dyn_t)),
      .RegfileMaxDepth(IftEntries)
  ) u_dyn (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (dyn_we_i),
      .waddr_i(dyn_waddr_i),
      .wdata_i(dyn_wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(dyn_ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
    end else begin
      log_valid_q <= dyn_we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    log_addr_q <= dyn_waddr_i;
    log_data_q <= dyn_wdata_i;
    rd_addr_q  <= raddr_i;
  end

  assign dyn_rdata_o = (log_valid_q && log_addr_q == rd_addr_q) ? log_data_q : dyn_ram_rdata;

  // Static fields are written once per packet by the commit and read only
  // by retransmit, NACK and timer work, so one single-port array serves. The
  // engine never reads it in a cycle that writes it.
  lug_ram_sp #(
      .Depth(IftEntries),
      .Width($bits(ift_static_t))
  ) u_static (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (static_re_i || static_we_i),
      .we_i   (static_we_i),
      .addr_i (static_we_i ? static_waddr_i : raddr_i),
      .wdata_i(static_wdata_i),
      .rdata_o(static_rdata_o)
  );

  `LUG_ASSERT(static_one_access, !(static_re_i && static_we_i))
  `LUG_ASSERT(free_list_never_full, !pair_push || pair_push_ready)
  `LUG_ASSERT(alloc_when_available, !alloc_i || alloc_valid_o)
  `LUG_ASSERT(free_of_live_entry, !free_i[0] || live_q[free_ift_i[0]])
  `LUG_ASSERT(second_free_of_live_entry, !free_i[1] || live_q[free_ift_i[1]])
  `LUG_ASSERT(frees_distinct, free_i != 2'b11 || free_ift_i[0] != free_ift_i[1])
  `LUG_ASSERT(set_of_free_entry, !live_set_i || !live_q[live_set_ift_i])
  `LUG_ASSERT(entries_in_range, 32'(used_q) <= IftEntries)
  `LUG_ASSERT(
      list_bounded,
      2 * 32'(pair_count) + 32'(spare_valid_q) + 32'(hold_valid_q) + 32'(used_q) <= IftEntries)

endmodule
