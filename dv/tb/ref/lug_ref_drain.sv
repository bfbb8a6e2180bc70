// Control frames that one plane's egress queue drops while the plane is down.
// Each is handed to the scoreboard with the cycle it was queued and the cycle
// the link last dropped, both in this monitor's count.
module lug_ref_drain
  import lug_tb_frame_pkg::*;
  import lug_ref_sb_pkg::*;
#(
    parameter int Instance   = 0,
    parameter int Plane      = 0,
    parameter int FrameBytes = 128,
    parameter int LenW       = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    plane_up_i,
    input logic                    push_i,
    input logic                    pop_i,
    input logic                    drop_i,
    input logic [8*FrameBytes-1:0] head_data_i,
    input logic [        LenW-1:0] head_len_i,
    input logic [            31:0] head_icrc_i
);

  lug_ref_scoreboard sink;
  longint cycle = 0;
  longint queued[$];
  longint down_since = -1;
  bit up_q = 1'b1;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni !== 1'b1) begin
      queued.delete();
      up_q = 1'b1;
    end else begin
      if (up_q && plane_up_i !== 1'b1) down_since = cycle;
      up_q = plane_up_i === 1'b1;
      if (pop_i === 1'b1) begin
        automatic longint at = queued.size() != 0 ? queued.pop_front() : -1;
        if (drop_i === 1'b1 && sink != null) sink.on_drained(Instance, Plane, frame(), at, down_since);
      end
      if (push_i === 1'b1) queued.push_back(cycle);
    end
  end

  // the egress lays the ICRC over the last four bytes as it sends
  function automatic lug_tb_frame frame();
    int length = int'(head_len_i);
    lug_tb_frame result = new(length);
    for (int index = 0; index < length; index++) result.data[index] = head_data_i[8*index+:8];
    for (int index = 0; index < 4; index++)
    if (length >= 4) result.data[length-4+index] = head_icrc_i[8*index+:8];
    result.plane = Plane;
    result.release_cycle = cycle;
    return result;
  endfunction

endmodule
