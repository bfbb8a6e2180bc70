`include "lug_assert.svh"

module lug_deliver_write
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;
  import lug_deliver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    cmd_valid_i,
    input  dl_cmd_t cmd_i,
    output logic    cmd_room_o,

    output logic                  rxb_rd_valid_o,
    output logic [ PlaneIdxW-1:0] rxb_rd_plane_o,
    output logic [RxBufLineW-1:0] rxb_rd_line_o,
    input  logic [       DpW-1:0] rxb_rd_data_i,

    output logic [NumPlanes-1:0]                   rxb_free_valid_o,
    output logic [NumPlanes-1:0][RxLineCountW-1:0] rxb_free_lines_o,

    output logic [ HostIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [     DpW-1:0] m_axi_wdata_o,
    output logic [ DpBytes-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,

    output logic      burst_valid_o,
    output dl_burst_t burst_o,
    input  logic      burst_pop_i,

    output logic burst_issued_o
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatCountW = PktLenW - DpByteW + 2;
  localparam int unsigned WDepth = 8;
  localparam int unsigned CmdInFlight = 3;
  localparam int unsigned ShiftW = DpByteW + 1;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
  } aw_t;

  typedef struct packed {
    logic [DpW-1:0]     data;
    logic [DpBytes-1:0] strb;
    logic               last;
  } w_t;

  // commands
  logic cmd_push_ready;
  logic head_valid;
  dl_cmd_t head;
  logic head_pop;
  logic [$clog2(CmdDepth+1)-1:0] cmd_count;

  lug_fifo_ram #(
      .Depth(CmdDepth),
      .Width($bits(dl_cmd_t))
  ) u_cmds (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(cmd_valid_i && cmd_push_ready),
      .push_ready_o(cmd_push_ready),
      .push_data_i (cmd_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (cmd_count)
  );

  assign cmd_room_o = 32'(cmd_count) + CmdInFlight < CmdDepth;

  // decode: bursts, rows and beats
  logic [DpByteW-1:0] offset;
  logic [12:0] page_room;
  logic [PktLenW-1:0] first_bytes;
  logic split;
  logic [BeatCountW-1:0] rows;
  logic [BeatCountW-1:0] beats;
  logic [BeatCountW-1:0] beats1;
  logic [ShiftW-1:0] last_end;

  assign offset = head.va[DpByteW-1:0];
  assign page_room = 13'(PageBytes) - 13'(head.va[11:0]);
  assign split = 13'(head.len) > page_room;
  assign first_bytes = split ? PktLenW'(page_room) : head.len;
  assign rows = BeatCountW'((32'(head.len) + DpBytes - 1) >> DpByteW);
  assign beats = BeatCountW'((32'(offset) + 32'(head.len) + DpBytes - 1) >> DpByteW);
  assign beats1 = BeatCountW'((32'(offset) + 32'(first_bytes) + DpBytes - 1) >> DpByteW);
  assign last_end = ShiftW'((32'(offset) + 32'(head.len) - 1) % DpBytes + 1);

  logic dec_valid_q;
  dl_cmd_t dec_q;
  logic [DpByteW-1:0] dec_offset_q;
  logic [BeatCountW-1:0] dec_rows_q;
  logic [BeatCountW-1:0] dec_beats_q;
  logic [BeatCountW-1:0] dec_beats1_q;
  logic [ShiftW-1:0] dec_end_q;
  aw_t [1:0] dec_aw_q;
  logic [1:0] dec_aw_left_q;
  logic dec_take;
  logic aw_push;
  logic aw_push_ready;
  logic burst_push_ready;
  dl_burst_t burst_push;

  assign head_pop = head_valid && (!dec_valid_q || dec_take);
  assign aw_push  = dec_valid_q && dec_aw_left_q != '0 && aw_push_ready && burst_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q   <= 1'b0;
      dec_aw_left_q <= '0;
    end else if (head_pop) begin
      dec_valid_q   <= 1'b1;
      dec_aw_left_q <= !head.write ? 2'd0 : split ? 2'd2 : 2'd1;
    end else begin
      if (dec_take) begin
        dec_valid_q <= 1'b0;
      end
      if (aw_push) begin
        dec_aw_left_q <= dec_aw_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      dec_q <= head;
      dec_offset_q <= offset;
      dec_rows_q <= rows;
      dec_beats_q <= beats;
      dec_beats1_q <= beats1;
      dec_end_q <= last_end;
      dec_aw_q[0].addr <= {head.va[AxiAddrW-1:DpByteW], DpByteW'(0)};
      dec_aw_q[0].len <= 8'(beats1 - 1'b1);
      // the second burst holds the remaining beats from the next page
      dec_aw_q[1].addr <= head.va + AxiAddrW'(first_bytes);
      dec_aw_q[1].len <= 8'(beats - beats1 - 1'b1);
    end else if (aw_push) begin
      dec_aw_q[0] <= dec_aw_q[1];
    end
  end

  // addresses and the bursts they answer for
  assign burst_push = '{
          qp: dec_q.qp,
          psn: dec_q.psn,
          attempt: dec_q.attempt,
          ev: dec_q.ev,
          plane: dec_q.plane,
          mark_number: dec_q.mark_number
      };

  lug_fifo #(
      .Depth(4),
      .Width($bits(aw_t))
  ) u_aw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(aw_push),
      .push_ready_o(aw_push_ready),
      .push_data_i (dec_aw_q[0]),
      .pop_valid_o (m_axi_awvalid_o),
      .pop_ready_i (m_axi_awready_i),
      .pop_data_o  ({m_axi_awaddr_o, m_axi_awlen_o}),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lug_fifo_ram #(
      .Depth(BurstDepth),
      .Width($bits(dl_burst_t))
  ) u_bursts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(aw_push),
      .push_ready_o(burst_push_ready),
      .push_data_i (burst_push),
      .pop_valid_o (burst_valid_o),
      .pop_ready_i (burst_pop_i),
      .pop_data_o  (burst_o),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign m_axi_awid_o = '0;
  assign m_axi_awsize_o = 3'($clog2(DpBytes));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;
  assign burst_issued_o = aw_push;

  // sequencer: one beat per cycle while the data FIFO has room
  logic cur_valid_q;
  // the burst fields were spent at decode
  /* verilator lint_off UNUSEDSIGNAL */
  dl_cmd_t cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DpByteW-1:0] cur_offset_q;
  logic [BeatCountW-1:0] cur_rows_q;
  logic [BeatCountW-1:0] cur_beats_q;
  logic [BeatCountW-1:0] cur_beats1_q;
  logic [ShiftW-1:0] cur_end_q;
  logic [BeatCountW-1:0] beat_q;
  logic [RxBufLineW-1:0] line_q;
  logic [$clog2(WDepth+1)-1:0] w_count;
  logic [$clog2(WDepth+1)-1:0] in_flight_q;
  logic credit;
  logic step;
  logic last_beat;
  logic free_now;

  assign credit = 32'(w_count) + 32'(in_flight_q) < WDepth;
  assign step = cur_valid_q && cur_q.write && credit;
  assign last_beat = beat_q == cur_beats_q - 1'b1;
  assign dec_take = dec_valid_q && dec_aw_left_q == '0 &&
      (!cur_valid_q || !cur_q.write || (step && last_beat));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      beat_q <= '0;
    end else if (dec_take) begin
      cur_valid_q <= 1'b1;
      beat_q <= '0;
    end else if (cur_valid_q && !cur_q.write) begin
      cur_valid_q <= 1'b0;
    end else if (step) begin
      beat_q <= beat_q + 1'b1;
      if (last_beat) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_take) begin
      cur_q <= dec_q;
      cur_offset_q <= dec_offset_q;
      cur_rows_q <= dec_rows_q;
      cur_beats_q <= dec_beats_q;
      cur_beats1_q <= dec_beats1_q;
      cur_end_q <= dec_end_q;
      line_q <= dec_q.buf_line;
    end else if (step) begin
      line_q <= line_q + RxBufLineW'(RxBanks);
    end
  end

  assign rxb_rd_valid_o = step && beat_q < cur_rows_q;
  assign rxb_rd_plane_o = cur_q.plane;
  assign rxb_rd_line_o = line_q;

  // lines go back with the last read of a command, or at once without a write
  assign free_now = cur_valid_q && (cur_q.write ? (step && beat_q == cur_rows_q - 1'b1) : 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rxb_free_valid_o <= '0;
    end else begin
      rxb_free_valid_o <= '0;
      if (free_now && cur_q.lines != '0) begin
        rxb_free_valid_o[PlaneSelW'(cur_q.plane)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumPlanes; p++) begin
      rxb_free_lines_o[p] <= cur_q.lines;
    end
  end

  // beat attributes, aligned with the read data
  typedef struct packed {
    logic               first;
    logic               read;
    logic [DpBytes-1:0] strb;
    logic               last;
    logic [ShiftW-1:0]  shift;
  } meta_t;

  meta_t meta_d;
  logic [RxbRdLatency-1:0] meta_valid_q;
  meta_t [RxbRdLatency-1:0] meta_q;

  always_comb begin
    logic [ShiftW-1:0] low;
    logic [ShiftW-1:0] high;
    low  = (beat_q == '0) ? ShiftW'(cur_offset_q) : '0;
    high = last_beat ? cur_end_q : ShiftW'(DpBytes);
    for (int unsigned b = 0; b < DpBytes; b++) begin
      meta_d.strb[b] = ShiftW'(b) >= low && ShiftW'(b) < high;
    end
    meta_d.first = beat_q == '0;
    meta_d.read  = beat_q < cur_rows_q;
    meta_d.last  = last_beat || beat_q == cur_beats1_q - 1'b1;
    meta_d.shift = ShiftW'(DpBytes) - ShiftW'(cur_offset_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[RxbRdLatency-2:0], step};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q <= {meta_q[RxbRdLatency-2:0], meta_d};
  end

  // rotation in two steps: multiples of eight bytes, then bytes
  logic [DpW-1:0] carry_q;
  logic [DpW-1:0] row;
  logic [2*DpW-1:0] pair;
  logic [DpW+63:0] coarse_d;
  logic [DpW+63:0] coarse_q;
  // the read flags were spent at the rotation
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t rot_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rot_valid_q;
  w_t w_push;

  assign row = meta_q[RxbRdLatency-1].read ? rxb_rd_data_i : '0;
  assign pair = {row, meta_q[RxbRdLatency-1].first ? {DpW{1'b0}} : carry_q};
  assign coarse_d = (DpW + 64)'(pair >> (64 * 32'(meta_q[RxbRdLatency-1].shift[ShiftW-1:3])));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_valid_q <= 1'b0;
    end else begin
      rot_valid_q <= meta_valid_q[RxbRdLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_valid_q[RxbRdLatency-1]) begin
      carry_q <= row;
      coarse_q <= coarse_d;
      rot_meta_q <= meta_q[RxbRdLatency-1];
    end
  end

  assign w_push.data = DpW'(coarse_q >> (8 * 32'(rot_meta_q.shift[2:0])));
  assign w_push.strb = rot_meta_q.strb;
  assign w_push.last = rot_meta_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + $bits(in_flight_q)'(step) - $bits(in_flight_q)'(rot_valid_q);
    end
  end

  logic w_push_ready;

  // wide entries go to the RAM wrapper to keep flop arrays under 4,096 bits
  lug_fifo_ram #(
      .Depth(WDepth),
      .Width($bits(w_t))
  ) u_w (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(rot_valid_q),
      .push_ready_o(w_push_ready),
      .push_data_i (w_push),
      .pop_valid_o (m_axi_wvalid_o),
      .pop_ready_i (m_axi_wready_i),
      .pop_data_o  ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}),
      .count_o     (w_count)
  );

  `LUG_ASSERT_KNOWN(control_known, {cmd_valid_i, m_axi_awready_i, m_axi_wready_i, burst_pop_i})
  `LUG_ASSERT(cmd_accepted, !cmd_valid_i || cmd_push_ready)
  `LUG_ASSERT(w_never_full, !rot_valid_q || w_push_ready)
  `LUG_ASSERT(write_has_beats, !(cur_valid_q && cur_q.write) || cur_beats_q != '0)
  `LUG_ASSERT(burst_fits, !aw_push || dec_aw_q[0].len < 8'(PageBytes / DpBytes))
  `LUG_ASSERT(single_free, $onehot0(rxb_free_valid_o))
  `LUG_ASSERT_HANDSHAKE(aw_hold, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o})
  `LUG_ASSERT_HANDSHAKE(w_hold, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                 m_axi_wlast_o})

endmodule
