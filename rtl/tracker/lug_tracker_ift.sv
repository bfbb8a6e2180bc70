`include "lug_assert.svh"

module lug_tracker_ift
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entry allocation
    output logic            alloc_valid_o,
    output logic [IftW-1:0] alloc_ift_o,
    output logic            alloc_fresh_o,
    input  logic            alloc_i,
    input  logic            free_i,
    input  logic [IftW-1:0] free_ift_i,
    output logic [    15:0] used_o,

    // live bits, set by the commit and cleared by the free
    input  logic            live_set_i,
    input  logic [IftW-1:0] live_set_ift_i,
    input  logic [IftW-1:0] engine_ift_i,
    output logic            engine_live_o,
    input  logic [IftW-1:0] wheel_ift_i,
    output logic            wheel_live_o,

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

  // entry free list with a counter for entries never handed out
  logic [CountW-1:0] fresh_q;
  logic fresh_left;
  logic list_valid;
  logic list_pop;
  logic [IftW-1:0] list_ift;
  logic list_push_ready;
  logic [CountW-1:0] list_count;
  logic [15:0] used_q;
  logic [IftEntries-1:0] live_q;

  assign fresh_left = fresh_q != CountW'(IftEntries);
  assign alloc_valid_o = list_valid || fresh_left;
  assign alloc_ift_o = list_valid ? list_ift : IftW'(fresh_q);
  assign alloc_fresh_o = !list_valid;
  assign list_pop = alloc_i && list_valid;
  assign used_o = used_q;

  lug_fifo_ram #(
      .Depth(IftEntries),
      .Width(IftW)
  ) u_free_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(free_i),
      .push_ready_o(list_push_ready),
      .push_data_i (free_ift_i),
      .pop_valid_o (list_valid),
      .pop_ready_i (list_pop),
      .pop_data_o  (list_ift),
      .count_o     (list_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      used_q  <= '0;
      live_q  <= '0;
    end else begin
      if (alloc_i && !list_valid) begin
        fresh_q <= fresh_q + 1'b1;
      end
      used_q <= used_q + 16'(alloc_i) - 16'(free_i);
      if (live_set_i) begin
        live_q[live_set_ift_i] <= 1'b1;
      end
      if (free_i) begin
        live_q[free_ift_i] <= 1'b0;
      end
    end
  end

  assign engine_live_o = live_q[engine_ift_i];
  assign wheel_live_o  = live_q[wheel_ift_i];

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
  `LUG_ASSERT(free_list_never_full, !free_i || list_push_ready)
  `LUG_ASSERT(alloc_when_available, !alloc_i || alloc_valid_o)
  `LUG_ASSERT(free_of_live_entry, !free_i || live_q[free_ift_i])
  `LUG_ASSERT(set_of_free_entry, !live_set_i || !live_q[live_set_ift_i])
  `LUG_ASSERT(entries_in_range, 32'(used_q) <= IftEntries)
  `LUG_ASSERT(list_bounded, 32'(list_count) + 32'(used_q) <= IftEntries)

endmodule
