`include "lug_assert.svh"

module lug_tracker_pool
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // block allocation
    output logic            alloc_valid_o,
    output logic [BlkW-1:0] alloc_blk_o,
    input  logic            alloc_i,
    input  logic            free_i,
    input  logic [BlkW-1:0] free_blk_i,
    output logic [    15:0] used_o,

    // block bits, read in E0 and delivered in E2
    input  logic                 bits_re_i,
    input  logic      [BlkW-1:0] bits_raddr_i,
    output blk_bits_t            bits_rdata_o,
    input  logic                 bits_we_i,
    input  logic      [BlkW-1:0] bits_waddr_i,
    input  blk_bits_t            bits_wdata_i,

    // psn slots, read in E0 and delivered in E1, one bank or both
    input  logic                  slot_re_i,
    input  logic                  slot_pair_i,
    input  logic  [SlotAddrW-1:0] slot_raddr_i,
    output slot_t                 slot_rdata_o,
    output slot_t [          1:0] slot_pair_rdata_o,
    input  logic                  slot_we_i,
    input  logic  [SlotAddrW-1:0] slot_waddr_i,
    input  slot_t                 slot_wdata_i
);

  localparam int unsigned BankDepth = NumBlocks * BlockPsns / 2;
  localparam int unsigned CountW = $clog2(NumBlocks + 1);

  // Blocks never handed out come from a counter, so reset needs no pass over
  // the free list.
  logic [CountW-1:0] fresh_q;
  logic fresh_left;
  logic list_valid;
  logic list_pop;
  logic [BlkW-1:0] list_blk;
  logic list_push_ready;
  logic [CountW-1:0] list_count;
  logic [15:0] used_q;

  assign fresh_left = fresh_q != CountW'(NumBlocks);
  assign alloc_valid_o = list_valid || fresh_left;
  assign alloc_blk_o = list_valid ? list_blk : BlkW'(fresh_q);
  assign list_pop = alloc_i && list_valid;
  assign used_o = used_q;

  lug_fifo_ram #(
      .Depth(NumBlocks),
      .Width(BlkW)
  ) u_free_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(free_i),
      .push_ready_o(list_push_ready),
      .push_data_i (free_blk_i),
      .pop_valid_o (list_valid),
      .pop_ready_i (list_pop),
      .pop_data_o  (list_blk),
      .count_o     (list_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      used_q  <= '0;
    end else begin
      if (alloc_i && !list_valid) begin
        fresh_q <= fresh_q + 1'b1;
      end
      used_q <= used_q + 16'(alloc_i) - 16'(free_i);
    end
  end

  // The engine writes the block bits in E2, so a read in E0 misses the writes
  // of the two cycles before its data is used and takes them from a log.
  blk_bits_t bits_ram_rdata;
  blk_bits_t bits_rdata_q;
  logic [1:0][BlkW-1:0] bits_rd_addr_q;
  logic [1:0] log_valid_q;
  logic [1:0][BlkW-1:0] log_addr_q;
  blk_bits_t [1:0] log_data_q;

  lug_ram_1r1w #(
      .Depth(NumBlocks),
      .Width($bits(blk_bits_t))
  ) u_bits (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (bits_we_i),
      .waddr_i(bits_waddr_i),
      .wdata_i(bits_wdata_i),
      .re_i   (bits_re_i),
      .raddr_i(bits_raddr_i),
      .rdata_o(bits_ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= '0;
    end else begin
      log_valid_q <= {log_valid_q[0], bits_we_i};
    end
  end

  always_ff @(posedge clk_i) begin
    bits_rd_addr_q <= {bits_rd_addr_q[0], bits_raddr_i};
    log_addr_q     <= {log_addr_q[0], bits_waddr_i};
    log_data_q     <= {log_data_q[0], bits_wdata_i};
    bits_rdata_q   <= bits_ram_rdata;
  end

  always_comb begin
    bits_rdata_o = bits_rdata_q;
    if (log_valid_q[1] && log_addr_q[1] == bits_rd_addr_q[1]) begin
      bits_rdata_o = log_data_q[1];
    end
    if (log_valid_q[0] && log_addr_q[0] == bits_rd_addr_q[1]) begin
      bits_rdata_o = log_data_q[0];
    end
  end

  // PSN slots sit in two single-port banks on PSN bit 0. The engine never reads
  // a bank in the cycle it writes it.
  logic read_bank_q;
  slot_t [1:0] bank_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = slot_re_i && (slot_pair_i || slot_raddr_i[0] == b[0]);
    assign bank_write = slot_we_i && slot_waddr_i[0] == b[0];

    lug_ram_sp #(
        .Depth(BankDepth),
        .Width($bits(slot_t))
    ) u_slots (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_read || bank_write),
        .we_i   (bank_write),
        .addr_i (bank_write ? slot_waddr_i[SlotAddrW-1:1] : slot_raddr_i[SlotAddrW-1:1]),
        .wdata_i(slot_wdata_i),
        .rdata_o(bank_rdata[b])
    );

    `LUG_ASSERT(bank_one_access, !(bank_read && bank_write))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= 1'b0;
    end else if (slot_re_i) begin
      read_bank_q <= slot_raddr_i[0];
    end
  end

  assign slot_rdata_o = bank_rdata[read_bank_q];
  assign slot_pair_rdata_o = bank_rdata;

  `LUG_ASSERT(free_list_never_full, !free_i || list_push_ready)
  `LUG_ASSERT(alloc_when_available, !alloc_i || alloc_valid_o)
  `LUG_ASSERT(blocks_in_range, 32'(used_q) <= NumBlocks)
  `LUG_ASSERT(list_bounded, 32'(list_count) + 32'(used_q) <= NumBlocks)

endmodule
