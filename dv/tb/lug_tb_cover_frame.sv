module lug_tb_cover_frame
  import lug_cfg_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [PlaneW-1:0] tdata_i,
    input  logic              tlast_i,
    input  logic              beat_i,
    output logic              done_o,
    output logic [       7:0] opcode_o,
    output logic [ DscpW-1:0] dscp_o,
    output logic [      15:0] ip_length_o,
    output logic [  QpnW-1:0] qpn_o,
    output logic              rtx_o,
    output logic [  PsnW-1:0] psn_o,
    output logic [       7:0] ext_byte3_o,
    output logic [       7:0] ext_byte4_o,
    output logic [      15:0] sack_seq_o
);

  localparam int unsigned BeatBytes = PlaneW / 8;

  logic [2:0] beat_q;
  logic [7:0] lane[BeatBytes];

  always_comb begin
    for (int i = 0; i < BeatBytes; i++) lane[i] = tdata_i[8*i+:8];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= '0;
      done_o      <= 1'b0;
      opcode_o    <= '0;
      dscp_o      <= '0;
      ip_length_o <= '0;
      qpn_o       <= '0;
      rtx_o       <= 1'b0;
      psn_o       <= '0;
      ext_byte3_o <= '0;
      ext_byte4_o <= '0;
      sack_seq_o  <= '0;
    end else begin
      done_o <= beat_i && tlast_i;

      if (beat_i) begin
        if (tlast_i) beat_q <= '0;
        else if (beat_q != 3'd7) beat_q <= beat_q + 3'd1;

        // header fields, lane is wire byte modulo 32
        case (beat_q)
          3'd0: begin
            dscp_o      <= {lane[14][3:0], lane[15][7:6]};
            ip_length_o <= {lane[18], lane[19]};
          end
          3'd1:    opcode_o <= lane[30];
          3'd2: begin
            qpn_o       <= {lane[3], lane[4], lane[5]};
            rtx_o       <= lane[6][6];
            psn_o       <= {lane[7], lane[8], lane[9]};
            ext_byte3_o <= lane[13];
            ext_byte4_o <= lane[14];
          end
          3'd3:    sack_seq_o <= {lane[0], lane[1]};
          default: ;
        endcase
      end
    end
  end

endmodule
