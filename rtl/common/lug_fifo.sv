`include "lug_assert.svh"

module lug_fifo #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned Width  = 32,
    localparam int unsigned CountW = $clog2(Depth + 1)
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

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic push_ready_q;
  logic push;
  logic pop;

  // A full FIFO takes no push even in a cycle that pops, because push_ready_o
  // is registered and ignores pop_ready_i. Depth 1 thus moves a word every
  // other cycle. clr_i blocks both transfers in its cycle.
  assign push_ready_o = push_ready_q && !clr_i;
  assign pop_valid_o = count_q != '0 && !clr_i;
  assign count_o = count_q;

  // a depth that is no power of two is read through a mux of its entries, so no read passes the
  // end of the array
  if (Depth == 2 ** PtrW) begin : g_read_index
    assign pop_data_o = mem_q[read_ptr_q];
  end else begin : g_read_mux
    always_comb begin
      pop_data_o = mem_q[0];
      for (int unsigned i = 1; i < Depth; i++) begin
        if (read_ptr_q == PtrW'(i)) begin
          pop_data_o = mem_q[i];
        end
      end
    end
  end

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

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

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      count_q      <= '0;
      push_ready_q <= 1'b0;
    end else begin
      count_q      <= count_d;
      push_ready_q <= count_d != Full;
      if (clr_i) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (push) begin
          write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
        end
        if (pop) begin
          read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
        end
      end
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_ptr_q] <= push_data_i;
    end
  end

  `LUG_ASSERT_KNOWN(control_known, {clr_i, push_valid_i, pop_ready_i})
  `LUG_ASSERT(count_in_range, 32'(count_q) <= Depth)
  `LUG_ASSERT(no_overflow, !push_ready_q || count_q != Full)
  `LUG_ASSERT(push_hold,
              push_valid_i && !push_ready_o && !clr_i |=> clr_i || (push_valid_i && $stable
              (push_data_i)))
  `LUG_ASSERT(pop_hold, pop_valid_o && !pop_ready_i |=> clr_i || (pop_valid_o && $stable
                        (pop_data_o)))

endmodule
