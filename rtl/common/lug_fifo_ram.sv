`include "lug_assert.svh"

module lug_fifo_ram #(
    parameter  int unsigned Depth       = 64,
    parameter  int unsigned Width       = 32,
    parameter  bit          ForceFlops  = 1'b0,
    parameter  bit          ForceMacros = 1'b0,
    localparam int unsigned CountW      = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clr_i,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  logic [ Width-1:0] push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output logic [ Width-1:0] pop_data_o,
    output logic [CountW-1:0] count_o
);

  // three words ahead cover one read in flight at one pop per cycle
  localparam int unsigned AheadDepth = 3;
  localparam int unsigned AheadCountW = $clog2(AheadDepth + 1);
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  logic [AddrW-1:0] write_addr_q;
  logic [AddrW-1:0] read_addr_q;
  logic [CountW-1:0] ram_count_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic push_ready_q;
  logic in_flight_q;
  logic push;
  logic pop;
  logic push_to_ram;
  logic push_ahead;
  logic read_ram;
  logic ahead_push_valid;
  logic ahead_push_ready;
  logic [Width-1:0] ahead_push_data;
  logic [Width-1:0] ram_rdata;
  logic [AheadCountW-1:0] ahead_count;
  logic ahead_room;

  // registered as in lug_fifo, so a full FIFO takes no push while it pops
  assign push_ready_o = push_ready_q && !clr_i;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  // room counts the read in flight, whose word lands next cycle
  assign ahead_room = 32'(ahead_count) + 32'(in_flight_q) < AheadDepth;
  // a push into an empty RAM with nothing in flight skips the RAM
  assign push_ahead = push && ram_count_q == '0 && !in_flight_q && ahead_room;
  assign push_to_ram = push && !push_ahead;
  assign read_ram = !clr_i && ram_count_q != '0 && ahead_room;

  always_comb begin
    count_d = count_q;
    if (clr_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
      ram_count_q  <= '0;
      count_q      <= '0;
      push_ready_q <= 1'b0;
      in_flight_q  <= 1'b0;
    end else begin
      count_q      <= count_d;
      push_ready_q <= count_d != Full;
      in_flight_q  <= read_ram;
      if (clr_i) begin
        write_addr_q <= '0;
        read_addr_q  <= '0;
        ram_count_q  <= '0;
      end else begin
        if (push_to_ram) begin
          write_addr_q <= (write_addr_q == LastAddr) ? '0 : write_addr_q + 1'b1;
        end
        if (read_ram) begin
          read_addr_q <= (read_addr_q == LastAddr) ? '0 : read_addr_q + 1'b1;
        end
        if (push_to_ram && !read_ram) begin
          ram_count_q <= ram_count_q + 1'b1;
        end else if (read_ram && !push_to_ram) begin
          ram_count_q <= ram_count_q - 1'b1;
        end
      end
    end
  end

  lug_ram_1r1w #(
      .Depth      (Depth),
      .Width      (Width),
      .ForceFlops (ForceFlops),
      .ForceMacros(ForceMacros),
      .NoCollision(1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_to_ram),
      .waddr_i(write_addr_q),
      .wdata_i(push_data_i),
      .re_i   (read_ram),
      .raddr_i(read_addr_q),
      .rdata_o(ram_rdata)
  );

  // output fifo
  assign ahead_push_valid = in_flight_q || push_ahead;
  assign ahead_push_data  = in_flight_q ? ram_rdata : push_data_i;

  lug_fifo #(
      .Depth(AheadDepth),
      .Width(Width)
  ) u_ahead (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .push_valid_i(ahead_push_valid),
      .push_ready_o(ahead_push_ready),
      .push_data_i (ahead_push_data),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data_o),
      .count_o     (ahead_count)
  );

  `LUG_ASSERT_KNOWN(control_known, {clr_i, push_valid_i, pop_ready_i})
  `LUG_ASSERT(count_in_range, 32'(count_q) <= Depth)
  `LUG_ASSERT(no_overflow, !push_ready_q || count_q != Full)
  `LUG_ASSERT(ahead_takes_word, !ahead_push_valid || ahead_push_ready || clr_i)
  `LUG_ASSERT(single_ahead_source, !(in_flight_q && push_ahead))
  `LUG_ASSERT(count_adds_up,
              clr_i || 32'(count_q) == 32'(ram_count_q) + 32'(in_flight_q) + 32'(ahead_count))
  `LUG_ASSERT(push_hold,
              push_valid_i && !push_ready_o && !clr_i |=> clr_i || (push_valid_i && $stable
              (push_data_i)))
  `LUG_ASSERT(pop_hold, pop_valid_o && !pop_ready_i |=> clr_i || (pop_valid_o && $stable
                        (pop_data_o)))

endmodule
