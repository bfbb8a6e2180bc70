module lug_tb_mac_tx
  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;
  import lug_tb_mac_pkg::*;
#(
    parameter string Name = "mac tx"
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [255:0] tdata_i,
    input  logic [ 31:0] tkeep_i,
    input  logic         tlast_i,
    input  logic         tvalid_i,
    output logic         tready_o
);

  lug_tb_mac_sink sink = new(Name);
  lug_tb_frame_dump dump;
  string dump_instance = "a";
  int dump_plane = 0;
  longint cycle = 0;
  logic ready_q = 1'b0;

  // tready falls with reset at once, as behind an asynchronous reset
  assign tready_o = ready_q && rst_ni;

  // frames wait in sink.completed for the test unless released here
  bit keep_frames = 1;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      sink.reset(tvalid_i);
    end else begin
      automatic longint previous = sink.frames;
      sink.cycle(cycle, tvalid_i, tdata_i, tkeep_i, tlast_i);
      if (sink.frames != previous) begin
        if (dump != null) dump.record(cycle, dump_instance, "tx", dump_plane, sink.completed[$]);
        if (!keep_frames) sink.completed.delete();
      end
    end
    ready_q <= sink.ready;
  end

endmodule
