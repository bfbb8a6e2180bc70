`include "lug_assert.svh"

module lug_work_stats
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // per-QP events
    input  logic                fetch_valid_i,
    output logic                fetch_ready_o,
    input  logic      [QpW-1:0] fetch_qp_i,
    input  logic                cpl_valid_i,
    input  stat_cpl_t           cpl_i,
    output logic                cpl_room_o,

    // counters of a QP cleared when it becomes ready
    input  logic           init_valid_i,
    output logic           init_ready_o,
    input  logic [QpW-1:0] init_qp_i,

    // configuration reads
    input  logic           cfg_valid_i,
    output logic           cfg_ready_o,
    input  logic [QpW-1:0] cfg_qp_i,
    output logic           cfg_done_o,
    output logic [   31:0] cfg_fetched_o,
    output logic [   31:0] cfg_cqes_o,
    output logic [   15:0] cfg_errors_o,

    // unit totals
    input  logic [NumTotals-1:0]       total_inc_i,
    output logic [NumTotals-1:0][31:0] totals_o
);

  localparam int unsigned InDepth = 4;
  localparam int unsigned InCountW = $clog2(InDepth + 1);
  localparam int unsigned CplW = $bits(stat_cpl_t);
  localparam int unsigned CfgPatience = 8;

  // event FIFOs
  logic fetch_valid;
  logic fetch_pop;
  logic [QpW-1:0] fetch_qp;
  logic [InCountW-1:0] fetch_count;
  logic cpl_valid;
  logic cpl_pop;
  logic [CplW-1:0] cpl_data;
  stat_cpl_t cpl;
  logic cpl_push_ready;
  logic [InCountW-1:0] cpl_count;

  lug_fifo #(
      .Depth(InDepth),
      .Width(QpW)
  ) u_fetch_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(fetch_valid_i),
      .push_ready_o(fetch_ready_o),
      .push_data_i (fetch_qp_i),
      .pop_valid_o (fetch_valid),
      .pop_ready_i (fetch_pop),
      .pop_data_o  (fetch_qp),
      .count_o     (fetch_count)
  );

  lug_fifo #(
      .Depth(InDepth),
      .Width(CplW)
  ) u_cpl_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(cpl_valid_i),
      .push_ready_o(cpl_push_ready),
      .push_data_i (cpl_i),
      .pop_valid_o (cpl_valid),
      .pop_ready_i (cpl_pop),
      .pop_data_o  (cpl_data),
      .count_o     (cpl_count)
  );

  assign cpl = stat_cpl_t'(cpl_data);

  // the completion pipeline may have one event ahead of its admission check
  assign cpl_room_o = 32'(cpl_count) <= InDepth - 2;

  // both counter RAMs run read-modify-write in two cycles; a clear or a
  // configuration read takes both at once
  logic fetch_p1_q;
  logic cpl_p1_q;
  logic both_idle;
  logic cfg_go;
  logic [3:0] cfg_age_q;
  logic init_go;
  logic read_go;
  logic read_p1_q;
  logic [QpW-1:0] fetch_p1_qp_q;
  stat_cpl_t cpl_event_q;

  assign both_idle = !fetch_p1_q && !cpl_p1_q && !read_p1_q;
  assign cfg_go = cfg_age_q == 4'(CfgPatience) || (!fetch_valid && !cpl_valid);
  assign init_ready_o = both_idle;
  assign init_go = init_valid_i && both_idle;
  assign cfg_ready_o = both_idle && !init_valid_i && cfg_go;
  assign read_go = cfg_valid_i && cfg_ready_o;
  assign fetch_pop = fetch_valid && !fetch_p1_q && !read_p1_q && !init_go && !read_go;
  assign cpl_pop = cpl_valid && !cpl_p1_q && !read_p1_q && !init_go && !read_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_age_q  <= '0;
      fetch_p1_q <= 1'b0;
      cpl_p1_q   <= 1'b0;
      read_p1_q  <= 1'b0;
    end else begin
      if (!cfg_valid_i || cfg_ready_o) begin
        cfg_age_q <= '0;
      end else if (cfg_age_q != 4'(CfgPatience)) begin
        cfg_age_q <= cfg_age_q + 1'b1;
      end
      fetch_p1_q <= fetch_pop;
      cpl_p1_q   <= cpl_pop;
      read_p1_q  <= read_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_pop) begin
      fetch_p1_qp_q <= fetch_qp;
    end
    if (cpl_pop) begin
      cpl_event_q <= cpl;
    end
  end

  // WQEs fetched per QP
  logic fetch_req;
  logic fetch_we;
  logic [QpW-1:0] fetch_addr;
  logic [31:0] fetch_wdata;
  logic [31:0] fetch_rdata;

  always_comb begin
    fetch_req = 1'b1;
    fetch_we = 1'b1;
    fetch_addr = fetch_p1_qp_q;
    fetch_wdata = fetch_rdata + 1'b1;
    if (fetch_p1_q) begin
      fetch_addr = fetch_p1_qp_q;
    end else if (init_go) begin
      fetch_addr  = init_qp_i;
      fetch_wdata = '0;
    end else if (read_go) begin
      fetch_we   = 1'b0;
      fetch_addr = cfg_qp_i;
    end else begin
      fetch_req  = fetch_pop;
      fetch_we   = 1'b0;
      fetch_addr = fetch_qp;
    end
  end

  lug_ram_sp #(
      .Depth(NumQp),
      .Width(32)
  ) u_fetched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (fetch_req),
      .we_i   (fetch_we),
      .addr_i (fetch_addr),
      .wdata_i(fetch_wdata),
      .rdata_o(fetch_rdata)
  );

  // CQEs written and error requests per QP
  logic cpl_req;
  logic cpl_we;
  logic [QpW-1:0] cpl_addr;
  logic [47:0] cpl_wdata;
  logic [47:0] cpl_rdata;

  always_comb begin
    cpl_req = 1'b1;
    cpl_we = 1'b1;
    cpl_addr = cpl_event_q.qp;
    cpl_wdata = {cpl_rdata[47:16] + 32'(cpl_event_q.cqe), cpl_rdata[15:0] + 16'(cpl_event_q.err)};
    if (cpl_p1_q) begin
      cpl_addr = cpl_event_q.qp;
    end else if (init_go) begin
      cpl_addr  = init_qp_i;
      cpl_wdata = '0;
    end else if (read_go) begin
      cpl_we   = 1'b0;
      cpl_addr = cfg_qp_i;
    end else begin
      cpl_req  = cpl_pop;
      cpl_we   = 1'b0;
      cpl_addr = cpl.qp;
    end
  end

  lug_ram_sp #(
      .Depth(NumQp),
      .Width(48)
  ) u_cpl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cpl_req),
      .we_i   (cpl_we),
      .addr_i (cpl_addr),
      .wdata_i(cpl_wdata),
      .rdata_o(cpl_rdata)
  );

  assign cfg_done_o = read_p1_q;
  assign cfg_fetched_o = fetch_rdata;
  assign cfg_cqes_o = cpl_rdata[47:16];
  assign cfg_errors_o = cpl_rdata[15:0];

  // unit totals
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      totals_o <= '0;
    end else begin
      for (int index = 0; index < NumTotals; index++) begin
        if (total_inc_i[index]) begin
          totals_o[index] <= totals_o[index] + 1'b1;
        end
      end
    end
  end

  `LUG_ASSERT(cpl_has_room, !cpl_valid_i || cpl_push_ready)
  `LUG_ASSERT(control_alone, !(init_go && read_go))
  `LUG_ASSERT(counts_in_range, 32'(fetch_count) <= InDepth && 32'(cpl_count) <= InDepth)

endmodule
