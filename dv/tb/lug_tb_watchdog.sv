module lug_tb_watchdog
  import lug_tb_pkg::*;
#(
    parameter longint DefaultCycles = 1_000_000
) (
    input logic clk_i
);

  longint limit = plusarg_int("watchdog_cycles", DefaultCycles);
  longint cycle = 0;
  bit expired = 0;

  // a self-test clears fatal to see expiry without ending the run
  bit fatal = 1;

  function automatic void set_limit(longint cycles);
    limit = cycles;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle == limit && !expired) begin
      expired = 1;
      if (fatal) begin
        fail($sformatf("watchdog: test still running after %0d cycles", limit));
        finish_test();
      end else begin
        $display("watchdog: expired after %0d cycles", limit);
      end
    end
  end

endmodule
