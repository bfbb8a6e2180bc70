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

  localparam int unsigned InDepth = 8;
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

  // the completion pipeline may have three events ahead of its admission check
  assign cpl_room_o = 32'(cpl_count) + 4 <= InDepth;

  // Each counter table counts one event per cycle: the row is read when the
  // event is taken and written back a cycle later, and an event right behind
  // one of the same QP sees the new count. A clear or a configuration read
  // takes both tables at once.
  typedef enum logic [1:0] {
    OpCount = 2'd0,
    OpInit  = 2'd1,
    OpRead  = 2'd2
  } op_e;

  logic cfg_go;
  logic [3:0] cfg_age_q;
  logic ctl_init;
  logic ctl_read;
  logic fetch_ok;
  logic cpl_ok;
  logic [QpW-1:0] fetch_addr;
  logic [QpW-1:0] cpl_addr;
  logic fetch_start;
  logic cpl_start;
  op_e start_op;

  assign cfg_go = cfg_age_q == 4'(CfgPatience) || (!fetch_valid && !cpl_valid);
  assign ctl_init = init_valid_i;
  assign ctl_read = !init_valid_i && cfg_valid_i && cfg_go;
  assign fetch_addr = ctl_init ? init_qp_i : (ctl_read ? cfg_qp_i : fetch_qp);
  assign cpl_addr = ctl_init ? init_qp_i : (ctl_read ? cfg_qp_i : cpl.qp);
  assign init_ready_o = ctl_init && fetch_ok && cpl_ok;
  assign cfg_ready_o = ctl_read && fetch_ok && cpl_ok;
  assign fetch_pop = !ctl_init && !ctl_read && fetch_valid && fetch_ok;
  assign cpl_pop = !ctl_init && !ctl_read && cpl_valid && cpl_ok;
  assign fetch_start = init_ready_o || cfg_ready_o || fetch_pop;
  assign cpl_start = init_ready_o || cfg_ready_o || cpl_pop;
  assign start_op = ctl_init ? OpInit : (ctl_read ? OpRead : OpCount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_age_q <= '0;
    end else if (!cfg_valid_i || cfg_ready_o) begin
      cfg_age_q <= '0;
    end else if (cfg_age_q != 4'(CfgPatience)) begin
      cfg_age_q <= cfg_age_q + 1'b1;
    end
  end

  logic fetch_p1_q;
  logic cpl_p1_q;
  op_e fetch_op_q;
  op_e cpl_op_q;
  logic [QpW-1:0] fetch_p1_qp_q;
  logic [QpW-1:0] cpl_p1_qp_q;
  logic cpl_cqe_q;
  logic cpl_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_p1_q <= 1'b0;
      cpl_p1_q   <= 1'b0;
    end else begin
      fetch_p1_q <= fetch_start;
      cpl_p1_q   <= cpl_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_start) begin
      fetch_op_q <= start_op;
      fetch_p1_qp_q <= fetch_addr;
    end
    if (cpl_start) begin
      cpl_op_q <= start_op;
      cpl_p1_qp_q <= cpl_addr;
      cpl_cqe_q <= cpl.cqe;
      cpl_err_q <= cpl.err;
    end
  end

  // WQEs fetched per QP
  logic [31:0] fetch_rdata;
  logic [31:0] fetch_wdata;

  assign fetch_wdata = (fetch_op_q == OpInit) ? '0 : fetch_rdata + 1'b1;

  lug_work_rmw #(
      .Depth(NumQp),
      .Width(32)
  ) u_fetched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_addr_i    (fetch_addr),
      .rd_ok_o      (fetch_ok),
      .rd_i         (fetch_start),
      .rdata_o      (fetch_rdata),
      .wr_may_i     (fetch_p1_q && fetch_op_q != OpRead),
      .wr_may_addr_i(fetch_p1_qp_q),
      .wr_i         (fetch_p1_q && fetch_op_q != OpRead),
      .wr_addr_i    (fetch_p1_qp_q),
      .wr_data_i    (fetch_wdata)
  );

  // CQEs written and error requests per QP
  logic [47:0] cpl_rdata;
  logic [47:0] cpl_wdata;

  assign cpl_wdata = (cpl_op_q == OpInit) ? '0 :
      {cpl_rdata[47:16] + 32'(cpl_cqe_q), cpl_rdata[15:0] + 16'(cpl_err_q)};

  lug_work_rmw #(
      .Depth(NumQp),
      .Width(48)
  ) u_cpl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_addr_i    (cpl_addr),
      .rd_ok_o      (cpl_ok),
      .rd_i         (cpl_start),
      .rdata_o      (cpl_rdata),
      .wr_may_i     (cpl_p1_q && cpl_op_q != OpRead),
      .wr_may_addr_i(cpl_p1_qp_q),
      .wr_i         (cpl_p1_q && cpl_op_q != OpRead),
      .wr_addr_i    (cpl_p1_qp_q),
      .wr_data_i    (cpl_wdata)
  );

  assign cfg_done_o = fetch_p1_q && fetch_op_q == OpRead;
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
  `LUG_ASSERT(control_alone, !(init_ready_o && cfg_ready_o))
  `LUG_ASSERT(both_tables_together,
              (fetch_p1_q && fetch_op_q != OpCount) == (cpl_p1_q && cpl_op_q != OpCount))
  `LUG_ASSERT(counts_in_range, 32'(fetch_count) <= InDepth && 32'(cpl_count) <= InDepth)

endmodule
