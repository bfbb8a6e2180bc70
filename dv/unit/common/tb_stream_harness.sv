// Drives one buffer (Kind 0 lug_fifo, 1 lug_fifo_ram, 2 lug_skid) with held
// pushes, random pops, clears and a phase of full-rate traffic.
module tb_stream_harness #(
    parameter int unsigned Kind        = 0,
    parameter int unsigned Depth       = 4,
    parameter int unsigned Width       = 32,
    parameter bit          ForceMacros = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    input  logic full_rate_i,
    output int   pops_o,
    output int   full_rate_pops_o,
    output int   errors_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam bit HasClear = Kind != 2;
  localparam int unsigned Capacity = (Kind == 2) ? 2 : Depth;

  logic clr;
  logic push_valid;
  logic push_ready;
  logic [Width-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [Width-1:0] pop_data;
  logic [CountW-1:0] count;

  if (Kind == 0) begin : g_fifo
    lug_fifo #(
        .Depth(Depth),
        .Width(Width)
    ) dut (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (clr),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );
  end else if (Kind == 1) begin : g_fifo_ram
    lug_fifo_ram #(
        .Depth      (Depth),
        .Width      (Width),
        .ForceMacros(ForceMacros)
    ) dut (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (clr),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );
  end else begin : g_skid
    lug_skid #(
        .Width(Width)
    ) dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (push_valid),
        .in_ready_o (push_ready),
        .in_data_i  (push_data),
        .out_valid_o(pop_valid),
        .out_ready_i(pop_ready),
        .out_data_o (pop_data)
    );
    assign count = '0;
  end

  logic [Width-1:0] model[$];
  int unsigned sequence_number;
  int unsigned push_percent;
  int unsigned pop_percent;

  // random word with the low bits of the sequence number on top
  function automatic logic [Width-1:0] next_word();
    logic [(Width+31)/32*32-1:0] word;
    for (int i = 0; i < (Width + 31) / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    for (int i = 0; i < 16 && i < Width; i++) begin
      word[Width-1-i] = sequence_number[15-i];
    end
    return word[Width-1:0];
  endfunction

  initial begin
    pops_o = 0;
    full_rate_pops_o = 0;
    errors_o = 0;
    push_percent = 60;
    pop_percent = 60;
  end

  // traffic mix changes every 256 cycles
  always @(posedge clk_i) begin
    if ($urandom_range(255) == 0) begin
      push_percent <= $urandom_range(100, 10);
      pop_percent  <= $urandom_range(100, 10);
    end
  end

  // producer holds each word until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid      <= 1'b0;
      push_data       <= '0;
      pop_ready       <= 1'b0;
      clr             <= 1'b0;
      sequence_number <= 0;
    end else begin
      if (!push_valid || push_ready) begin
        push_valid <= run_i && (full_rate_i || $urandom_range(99) < push_percent);
        push_data <= next_word();
        sequence_number <= sequence_number + 1;
      end
      pop_ready <= full_rate_i || $urandom_range(99) < pop_percent;
      clr <= HasClear && !full_rate_i && $urandom_range(400) == 0;
    end
  end

  // checker
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
    end else begin
      if (HasClear && 32'(count) != model.size()) begin
        $error("%m: count %0d, model holds %0d", count, model.size());
        errors_o++;
      end
      if (model.size() > Capacity) begin
        $error("%m: %0d words held, capacity %0d", model.size(), Capacity);
        errors_o++;
      end
      if (pop_valid && model.size() == 0) begin
        $error("%m: pop valid while empty");
        errors_o++;
      end
      if (pop_valid && pop_ready) begin
        if (model.size() != 0) begin
          if (pop_data !== model[0]) begin
            $error("%m: popped %h, expected %h", pop_data, model[0]);
            errors_o++;
          end
          void'(model.pop_front());
        end
        pops_o++;
        if (full_rate_i) begin
          full_rate_pops_o++;
        end
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
      end
      if (clr) begin
        model.delete();
      end
    end
  end

  // nothing is taken or offered in reset
  always @(posedge clk_i) begin
    if (!rst_ni && (push_ready || pop_valid)) begin
      $error("%m: transfer offered in reset");
      errors_o++;
    end
  end

endmodule
