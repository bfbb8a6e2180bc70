module lug_tb_mac_rx
  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;
  import lug_tb_mac_pkg::*;
#(
    parameter string Name = "mac rx"
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic [255:0] tdata_o,
    output logic [ 31:0] tkeep_o,
    output logic         tlast_o,
    output logic         tuser_o,
    output logic         tvalid_o,
    input  logic         tready_i
);

  lug_tb_mac_source source = new(Name);
  lug_tb_frame_dump dump;
  string dump_instance = "a";
  int dump_plane = 0;
  longint cycle = 0;
  logic valid_q = 1'b0;

  // tvalid falls with reset at once, as behind an asynchronous reset
  assign tvalid_o = valid_q && rst_ni;

  function automatic void send(lug_tb_frame frame);
    if (dump != null) dump.record(cycle, dump_instance, "rx", dump_plane, frame);
    source.push(frame);
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) source.reset(tready_i);
    else source.cycle(cycle, tready_i);
    valid_q <= source.valid;
    tdata_o <= source.data;
    tkeep_o <= source.keep;
    tlast_o <= source.last;
    tuser_o <= source.user;
  end

  initial begin
    tdata_o = '0;
    tkeep_o = '0;
    tlast_o = 1'b0;
    tuser_o = 1'b0;
  end

endmodule
