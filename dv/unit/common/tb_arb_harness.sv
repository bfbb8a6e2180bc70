// Round-robin arbiter against a pointer model, and the arbiter's
// lowest-set search against a linear scan.
module tb_arb_harness #(
    parameter int unsigned N = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   grants_o,
    output int   errors_o
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] req;
  logic advance;
  logic take;
  logic [N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic gnt_valid;
  logic found;
  logic [IdxW-1:0] lowest;

  lug_rr_arb #(
      .N(N)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .advance_i  (advance),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  lug_lowest_set #(
      .Width(N)
  ) u_lowest (
      .in_i   (req),
      .found_o(found),
      .idx_o  (lowest)
  );

  // the next requester to win is the first at or after next_first
  int next_first;
  int expected;
  int waited[N];

  function automatic logic [N-1:0] random_req();
    logic [N-1:0] bits;
    int density;
    density = $urandom_range(3);
    for (int i = 0; i < N; i++) begin
      bits[i] = (density == 0) ? ($urandom_range(N) == 0) : ($urandom_range(density) == 0);
    end
    return bits;
  endfunction

  initial begin
    grants_o = 0;
    errors_o = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req  <= '0;
      take <= 1'b0;
    end else begin
      req  <= run_i ? random_req() : '0;
      take <= $urandom_range(3) != 0;
    end
  end

  assign advance = take && gnt_valid;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_first = 0;
      for (int i = 0; i < N; i++) begin
        waited[i] = 0;
      end
    end else begin
      expected = -1;
      for (int k = 0; k < N; k++) begin
        if (expected < 0 && req[(next_first+k)%N]) begin
          expected = (next_first + k) % N;
        end
      end

      // lowest set bit
      if (found != (req != '0) || (found && (!req[lowest] || (req & ((N'(1) << lowest) - 1)) != '0)))
          begin
        $error("%m: lowest set of %b gave %0d, found %b", req, lowest, found);
        errors_o++;
      end

      // grant
      if (gnt_valid != (expected >= 0)) begin
        $error("%m: grant valid %b for requests %b", gnt_valid, req);
        errors_o++;
      end else if (expected >= 0 && (32'(gnt_idx) != expected || gnt != N'(1) << expected)) begin
        $error("%m: grant %0d (%b), expected %0d for requests %b", gnt_idx, gnt, expected, req);
        errors_o++;
      end

      // a waiting requester wins within N grants
      if (advance && gnt_valid) begin
        grants_o++;
        next_first = (expected + 1) % N;
        for (int i = 0; i < N; i++) begin
          if (req[i] && i != expected) begin
            waited[i]++;
            if (waited[i] > N - 1) begin
              $error("%m: requester %0d passed over %0d times", i, waited[i]);
              errors_o++;
            end
          end else begin
            waited[i] = 0;
          end
        end
      end
    end
  end

endmodule
