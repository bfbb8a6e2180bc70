module lug_tb_fabric
  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;
  import lug_tb_mac_pkg::*;
  import lug_tb_fabric_pkg::*;
#(
    parameter int NumPlanes = 4,
    parameter bit [63:0] Seed = 64'd1
) (
    input logic clk_i,
    input logic rst_a_ni,
    input logic rst_b_ni,

    input  logic [NumPlanes-1:0][255:0] a_tx_tdata_i,
    input  logic [NumPlanes-1:0][ 31:0] a_tx_tkeep_i,
    input  logic [NumPlanes-1:0]        a_tx_tlast_i,
    input  logic [NumPlanes-1:0]        a_tx_tvalid_i,
    output logic [NumPlanes-1:0]        a_tx_tready_o,
    output logic [NumPlanes-1:0][255:0] a_rx_tdata_o,
    output logic [NumPlanes-1:0][ 31:0] a_rx_tkeep_o,
    output logic [NumPlanes-1:0]        a_rx_tlast_o,
    output logic [NumPlanes-1:0]        a_rx_tuser_o,
    output logic [NumPlanes-1:0]        a_rx_tvalid_o,
    input  logic [NumPlanes-1:0]        a_rx_tready_i,
    output logic [NumPlanes-1:0]        a_plane_up_o,

    input  logic [NumPlanes-1:0][255:0] b_tx_tdata_i,
    input  logic [NumPlanes-1:0][ 31:0] b_tx_tkeep_i,
    input  logic [NumPlanes-1:0]        b_tx_tlast_i,
    input  logic [NumPlanes-1:0]        b_tx_tvalid_i,
    output logic [NumPlanes-1:0]        b_tx_tready_o,
    output logic [NumPlanes-1:0][255:0] b_rx_tdata_o,
    output logic [NumPlanes-1:0][ 31:0] b_rx_tkeep_o,
    output logic [NumPlanes-1:0]        b_rx_tlast_o,
    output logic [NumPlanes-1:0]        b_rx_tuser_o,
    output logic [NumPlanes-1:0]        b_rx_tvalid_o,
    input  logic [NumPlanes-1:0]        b_rx_tready_i,
    output logic [NumPlanes-1:0]        b_plane_up_o
);

  lug_tb_fabric_model model = new(NumPlanes, Seed);
  longint cycle = 0;
  logic [NumPlanes-1:0] link_down_a = '0;
  logic [NumPlanes-1:0] link_down_b = '0;

  // a failed plane loses every frame on it, but its link status goes low only
  // on the sides named, to model a failure behind the switch as well
  function automatic void fail_plane(int plane, bit a_side_down, bit b_side_down);
    model.plane_failed[plane] = 1'b1;
    link_down_a[plane] = a_side_down;
    link_down_b[plane] = b_side_down;
  endfunction

  function automatic void restore_plane(int plane);
    model.plane_failed[plane] = 1'b0;
    link_down_a[plane] = 1'b0;
    link_down_b[plane] = 1'b0;
  endfunction

  function automatic void open_dump(string path);
    lug_tb_frame_dump dump = new(path);
    model.set_dump(dump);
  endfunction

  function automatic void close_dump();
    model.close_dump();
  endfunction

  function automatic void start_monitors();
    for (int direction = 0; direction < 2; direction++)
    for (int plane = 0; plane < NumPlanes; plane++) begin
      model.sinks[direction][plane].monitor.start(cycle);
      model.sources[direction][plane].monitor.start(cycle);
    end
  endfunction

  function automatic void stop_monitors();
    for (int direction = 0; direction < 2; direction++)
    for (int plane = 0; plane < NumPlanes; plane++) begin
      model.sinks[direction][plane].monitor.stop(cycle);
      model.sources[direction][plane].monitor.stop(cycle);
    end
  endfunction

  function automatic void report();
    model.report();
    for (int direction = 0; direction < 2; direction++)
    for (int plane = 0; plane < NumPlanes; plane++)
    $display("%s", model.sinks[direction][plane].monitor.report(cycle));
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;

    for (int plane = 0; plane < NumPlanes; plane++) begin
      model.step_sink(DirAToB, plane, cycle, !rst_a_ni, a_tx_tvalid_i[plane], a_tx_tdata_i[plane],
                      a_tx_tkeep_i[plane], a_tx_tlast_i[plane]);
      model.step_sink(DirBToA, plane, cycle, !rst_b_ni, b_tx_tvalid_i[plane], b_tx_tdata_i[plane],
                      b_tx_tkeep_i[plane], b_tx_tlast_i[plane]);
    end

    for (int plane = 0; plane < NumPlanes; plane++) begin
      model.step_source(DirAToB, plane, cycle, !rst_b_ni, b_rx_tready_i[plane]);
      model.step_source(DirBToA, plane, cycle, !rst_a_ni, a_rx_tready_i[plane]);
    end

    for (int plane = 0; plane < NumPlanes; plane++) begin
      automatic lug_tb_mac_source to_b = model.sources[DirAToB][plane];
      automatic lug_tb_mac_source to_a = model.sources[DirBToA][plane];
      a_tx_tready_o[plane] <= model.sinks[DirAToB][plane].ready;
      b_tx_tready_o[plane] <= model.sinks[DirBToA][plane].ready;
      b_rx_tvalid_o[plane] <= to_b.valid;
      b_rx_tdata_o[plane]  <= to_b.data;
      b_rx_tkeep_o[plane]  <= to_b.keep;
      b_rx_tlast_o[plane]  <= to_b.last;
      b_rx_tuser_o[plane]  <= to_b.user;
      a_rx_tvalid_o[plane] <= to_a.valid;
      a_rx_tdata_o[plane]  <= to_a.data;
      a_rx_tkeep_o[plane]  <= to_a.keep;
      a_rx_tlast_o[plane]  <= to_a.last;
      a_rx_tuser_o[plane]  <= to_a.user;
      a_plane_up_o[plane]  <= !link_down_a[plane];
      b_plane_up_o[plane]  <= !link_down_b[plane];
    end
  end

  initial begin
    a_tx_tready_o = '0;
    b_tx_tready_o = '0;
    a_rx_tvalid_o = '0;
    b_rx_tvalid_o = '0;
    a_rx_tdata_o  = '0;
    b_rx_tdata_o  = '0;
    a_rx_tkeep_o  = '0;
    b_rx_tkeep_o  = '0;
    a_rx_tlast_o  = '0;
    b_rx_tlast_o  = '0;
    a_rx_tuser_o  = '0;
    b_rx_tuser_o  = '0;
    a_plane_up_o  = '1;
    b_plane_up_o  = '1;
  end

endmodule
