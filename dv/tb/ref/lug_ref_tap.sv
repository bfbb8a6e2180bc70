module lug_ref_tap
  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;
  import lug_ref_sb_pkg::*;
#(
    parameter int Planes   = 4,
    parameter int Instance = 0,
    parameter bit Transmit = 1'b1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [Planes-1:0][255:0] tdata_i,
    input logic [Planes-1:0][ 31:0] tkeep_i,
    input logic [Planes-1:0]        tlast_i,
    input logic [Planes-1:0]        tuser_i,
    input logic [Planes-1:0]        tvalid_i,
    input logic [Planes-1:0]        tready_i
);

  lug_ref_frame_sink sink;
  longint cycle = 0;
  longint frames = 0;
  byte unsigned partial[Planes][$];
  longint first_beat[Planes];

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    for (int plane = 0; plane < Planes; plane++) begin
      if (!rst_ni) begin
        partial[plane].delete();
      end else if (tvalid_i[plane] === 1'b1 && tready_i[plane] === 1'b1) begin
        if (partial[plane].size() == 0) first_beat[plane] = cycle;
        for (int lane = 0; lane < 32; lane++)
        if (tkeep_i[plane][lane] === 1'b1) partial[plane].push_back(tdata_i[plane][8*lane+:8]);
        if (tlast_i[plane] === 1'b1) begin
          automatic lug_tb_frame frame = new(partial[plane].size());
          for (int index = 0; index < partial[plane].size(); index++)
          frame.data[index] = partial[plane][index];
          frame.bad = !Transmit && tuser_i[plane] === 1'b1;
          frame.plane = plane;
          frame.ingress_cycle = first_beat[plane];
          frame.release_cycle = cycle;
          partial[plane].delete();
          frames++;
          if (sink != null) sink.on_frame(Instance, Transmit, plane, frame);
        end
      end
    end
  end

endmodule
