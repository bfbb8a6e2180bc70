`include "lug_assert.svh"

module lug_work_rmw #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    parameter  int unsigned Banks = 4,
    parameter  int unsigned Slots = 2,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // read of the operation entering the pipeline
    input  logic [AddrW-1:0] rd_addr_i,
    output logic             rd_ok_o,
    input  logic             rd_i,

    // the next cycle: the row as the operation must see it
    output logic [Width-1:0] rdata_o,

    // write-back of the operation that reads rdata_o
    input logic             wr_may_i,
    input logic [AddrW-1:0] wr_may_addr_i,
    input logic             wr_i,
    input logic [AddrW-1:0] wr_addr_i,
    input logic [Width-1:0] wr_data_i
);

  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned BankDepth = Depth / Banks;
  localparam int unsigned BankAddrW = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned CountW = $clog2(Slots + 1);

  // the bank is the low address bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankW-1:0] bank_of(input logic [AddrW-1:0] addr);
    if (Banks > 1) return BankW'(addr);
    return '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [BankAddrW-1:0] row_of(input logic [AddrW-1:0] addr);
    if (Banks > 1) return BankAddrW'(addr >> BankW);
    return BankAddrW'(addr);
  endfunction

  logic [Banks-1:0][Slots-1:0] valid_q;
  logic [Banks-1:0][Slots-1:0][AddrW-1:0] addr_q;
  logic [Banks-1:0][Slots-1:0][Width-1:0] data_q;
  logic [Banks-1:0][CountW-1:0] count;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      count[b] = '0;
      for (int s = 0; s < Slots; s++) count[b] = count[b] + CountW'(valid_q[b][s]);
    end
  end

  // A single bank still has a one-bit bank index, so every read of a per-bank
  // array checks the index against Banks. The netlist then cannot differ from
  // simulation for an index with no bank.
  logic [ BankW-1:0] rd_now_bank;
  logic [CountW-1:0] rd_now_count;

  // admission: a read stops its bank from draining, so a full bank is read
  // only when the operation ahead cannot add to it
  assign rd_now_bank = bank_of(rd_addr_i);
  assign rd_now_count = 32'(rd_now_bank) < Banks ? count[rd_now_bank] : '0;
  assign rd_ok_o = !(wr_may_i && bank_of(
      wr_may_addr_i
  ) == rd_now_bank && 32'(rd_now_count) == Slots);

  // drain one buffered write per bank that is not read
  logic [Banks-1:0] retire;
  logic [Banks-1:0][SlotW-1:0] retire_slot;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      retire[b] = 1'b0;
      retire_slot[b] = '0;
      if (!(rd_i && bank_of(rd_addr_i) == BankW'(b))) begin
        for (int s = Slots - 1; s >= 0; s--) begin
          if (valid_q[b][s]) begin
            retire[b] = 1'b1;
            retire_slot[b] = SlotW'(s);
          end
        end
      end
    end
  end

  // write-back into the buffer; a row already buffered is overwritten in
  // place, so a single busy row never fills its bank
  logic [BankW-1:0] wr_bank;
  logic wr_match;
  logic wr_found;
  logic [SlotW-1:0] wr_slot;

  logic [Slots-1:0] wr_valid;
  logic [Slots-1:0][AddrW-1:0] wr_addrs;
  logic wr_retire;
  logic [SlotW-1:0] wr_retire_slot;

  assign wr_bank = bank_of(wr_addr_i);
  assign wr_valid = 32'(wr_bank) < Banks ? valid_q[wr_bank] : '0;
  assign wr_addrs = 32'(wr_bank) < Banks ? addr_q[wr_bank] : '0;
  assign wr_retire = 32'(wr_bank) < Banks ? retire[wr_bank] : 1'b0;
  assign wr_retire_slot = 32'(wr_bank) < Banks ? retire_slot[wr_bank] : '0;

  always_comb begin
    wr_match = 1'b0;
    wr_found = 1'b0;
    wr_slot  = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (wr_valid[s] && wr_addrs[s] == wr_addr_i) begin
        wr_match = 1'b1;
        wr_slot  = SlotW'(s);
      end
    end
    if (!wr_match) begin
      for (int s = Slots - 1; s >= 0; s--) begin
        if (!wr_valid[s] || (wr_retire && wr_retire_slot == SlotW'(s))) begin
          wr_found = 1'b1;
          wr_slot  = SlotW'(s);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (retire[b]) valid_q[b][retire_slot[b]] <= 1'b0;
      end
      if (wr_i) valid_q[wr_bank][wr_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_i) begin
      addr_q[wr_bank][wr_slot] <= wr_addr_i;
      data_q[wr_bank][wr_slot] <= wr_data_i;
    end
  end

  // banks
  logic [Banks-1:0][Width-1:0] bank_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic bank_read;

    assign bank_read = rd_i && bank_of(rd_addr_i) == BankW'(b);

    lug_ram_sp #(
        .Depth(BankDepth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_read || retire[b]),
        .we_i   (!bank_read),
        .addr_i (bank_read ? row_of(rd_addr_i) : row_of(addr_q[b][retire_slot[b]])),
        .wdata_i(data_q[b][retire_slot[b]]),
        .rdata_o(bank_rdata[b])
    );
  end

  // A buffered write of the row replaces the RAM data, because the RAM still
  // holds the row as it was before the operation ahead.
  logic [AddrW-1:0] rd_addr_q;
  logic [BankW-1:0] rd_bank;

  always_ff @(posedge clk_i) begin
    if (rd_i) rd_addr_q <= rd_addr_i;
  end

  logic [Width-1:0] rd_ram;
  logic [Slots-1:0] rd_valid;
  logic [Slots-1:0][AddrW-1:0] rd_addrs;
  logic [Slots-1:0][Width-1:0] rd_datas;

  assign rd_bank  = bank_of(rd_addr_q);
  assign rd_ram   = 32'(rd_bank) < Banks ? bank_rdata[rd_bank] : '0;
  assign rd_valid = 32'(rd_bank) < Banks ? valid_q[rd_bank] : '0;
  assign rd_addrs = 32'(rd_bank) < Banks ? addr_q[rd_bank] : '0;
  assign rd_datas = 32'(rd_bank) < Banks ? data_q[rd_bank] : '0;

  always_comb begin
    rdata_o = rd_ram;
    for (int s = 0; s < Slots; s++) begin
      if (rd_valid[s] && rd_addrs[s] == rd_addr_q) rdata_o = rd_datas[s];
    end
  end

  `LUG_ASSERT(write_has_slot, !wr_i || wr_match || wr_found)
  `LUG_ASSERT(read_admitted, !rd_i || rd_ok_o)
  `LUG_ASSERT(write_announced, !wr_i || (wr_may_i && wr_may_addr_i == wr_addr_i) || Banks == 1)
  `LUG_ASSERT(addr_in_range, !rd_i || 32'(rd_addr_i) < Depth)
  `LUG_COVER(bank_full, 32'(count[wr_bank]) == Slots && wr_i)

endmodule
