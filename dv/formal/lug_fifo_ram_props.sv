`include "lug_formal.svh"

// Internal rules of lug_fifo_ram. The word order is checked by
// lug_fifo_props, bound below as well.
module lug_fifo_ram_props #(
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clr_i,
    input logic             push_to_ram,
    input logic             read_ram,
    input logic [AddrW-1:0] write_addr_q,
    input logic [AddrW-1:0] read_addr_q,
    input logic             ahead_push_valid,
    input logic             ahead_push_ready
);

  `LUG_PROP_ASSERT(fifo_ram_no_collision, !(push_to_ram && read_ram && write_addr_q == read_addr_q))
  `LUG_PROP_ASSERT(fifo_ram_ahead_takes_word, !ahead_push_valid || ahead_push_ready || clr_i)

endmodule

bind lug_fifo_ram lug_fifo_ram_props #(
    .Depth(Depth)
) u_fifo_ram_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clr_i           (clr_i),
    .push_to_ram     (push_to_ram),
    .read_ram        (read_ram),
    .write_addr_q    (write_addr_q),
    .read_addr_q     (read_addr_q),
    .ahead_push_valid(ahead_push_valid),
    .ahead_push_ready(ahead_push_ready)
);

// a word in the RAM reaches the output two cycles after its read starts
bind lug_fifo_ram lug_fifo_props #(
    .Depth       (Depth),
    .Width       (Width),
    .OfferLatency(2)
) u_fifo_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr_i),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data_o),
    .count_o     (count_o)
);
