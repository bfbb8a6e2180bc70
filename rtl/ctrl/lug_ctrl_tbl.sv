`include "lug_assert.svh"

// the staging words are the write row on the configuration bus, so the
// register decoder refuses writes to them while a command is busy
module lug_ctrl_tbl
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // staging and index writes, byte strobes honoured
    input logic                        stage_we_i,
    input logic [$clog2(TblWords)-1:0] stage_word_i,
    input logic [       AxilDataW-1:0] wdata_i,
    input logic [                 3:0] strb_i,
    input logic                        index_we_i,

    // command
    input  logic                 start_i,
    input  logic [AxilDataW-1:0] cmd_i,
    output logic                 busy_o,
    output logic                 error_o,
    output logic [AxilDataW-1:0] cmd_o,

    output logic [ TblWords-1:0][AxilDataW-1:0] stage_o,
    output logic [CfgIndexW-1:0]                index_o,

    // controller statistics
    input logic [NumCtrlStats-1:0] stat_inc_i,

    // starting PSNs kept by the QP state machine
    output logic              psn_we_o,
    output logic    [QpW-1:0] psn_wqp_o,
    output qp_psn_t           psn_wdata_o,
    output logic              psn_rd_req_o,
    output logic    [QpW-1:0] psn_rd_qp_o,
    input  logic              psn_rd_gnt_i,
    input  logic              psn_rd_valid_i,
    input  qp_psn_t           psn_rd_i,

    // QP state for the context write check
    output logic                chk_req_o,
    output logic      [QpW-1:0] chk_qp_o,
    input  logic                chk_gnt_i,
    input  logic                chk_valid_i,
    input  qp_state_e           chk_state_i,

    // configuration bus
    output logic     [NumUnits-1:0] cfg_req_valid_o,
    input  logic     [NumUnits-1:0] cfg_req_ready_i,
    output cfg_req_t                cfg_req_o,
    input  logic     [NumUnits-1:0] cfg_rsp_valid_i,
    input  cfg_rsp_t [NumUnits-1:0] cfg_rsp_i
);

  localparam int unsigned RspWaitW = 8;
  localparam logic [NumUnits-1:0] AllUnits = {{(NumUnits - 1) {1'b1}}, 1'b0};

  logic [TblWords-1:0][AxilDataW-1:0] stage_q;
  logic [CfgIndexW-1:0] index_q;
  logic [3:0] unit_q;
  logic write_q;
  logic [CfgTableW-1:0] table_q;
  logic busy_q;
  logic error_q;
  logic [NumUnits-1:0] req_valid_q;
  logic [NumUnits-1:0] req_valid_d;
  logic [NumUnits-1:0] pending_q;
  logic [NumUnits-1:0] pending_d;
  logic [NumUnits-1:0] accepted;
  logic [NumUnits-1:0] rsp_valid;
  logic rsp_err;
  logic [CfgRowW-1:0] rsp_rdata;
  logic rsp_load;
  logic [3:0] cmd_unit;
  logic cmd_write;
  logic [CfgTableW-1:0] cmd_table;
  logic [NumUnits-1:0] cmd_targets;
  logic cmd_local;
  logic local_ok;
  logic local_write;
  logic local_read;
  logic qpc_index_ok;
  logic local_qpc;
  logic qpc_write;
  logic qpc_read;
  logic qpc_guard;
  logic chk_req_q;
  logic chk_wait_q;
  logic chk_pass;
  logic chk_fail;
  logic psn_keep_q;
  logic [NumUnits-1:0] targets_q;
  logic psn_we_q;
  logic psn_rd_q;
  logic psn_wait_q;
  logic psn_done;
  logic [NumCtrlStats-1:0] stat_inc_q;
  logic [NumCtrlStats-1:0][AxilDataW-1:0] stat_q;
  logic [RspWaitW-1:0] rsp_wait_q;

  // command decode
  assign cmd_unit  = cmd_i[TblCmdUnitLsb+:4];
  assign cmd_write = cmd_i[TblCmdWriteBit];
  assign cmd_table = cmd_i[TblCmdTableLsb+:CfgTableW];
  assign cmd_local = cmd_unit == UnitCtrl;

  always_comb begin
    cmd_targets = '0;
    if (cmd_unit == UnitAll) begin
      cmd_targets = cmd_write ? AllUnits : '0;
    end else if (!cmd_local && 32'(cmd_unit) < NumUnits) begin
      cmd_targets[cmd_unit] = 1'b1;
    end
  end

  // the controller keeps the starting PSNs of TblQpc, from a broadcast write
  // or its own
  assign qpc_index_ok = 32'(index_q) < NumQp;
  assign local_qpc = cmd_local && cmd_table == TblQpc && qpc_index_ok;
  assign local_ok = (cmd_local && cmd_table == TblStats && index_q == '0) || local_qpc;
  assign local_write = start_i && local_ok && !local_qpc && cmd_write;
  assign local_read = start_i && local_ok && !local_qpc && !cmd_write;
  assign qpc_write = start_i && cmd_write && cmd_table == TblQpc && qpc_index_ok &&
      (cmd_local || cmd_unit == UnitAll);
  assign qpc_read = start_i && local_qpc && !cmd_write;

  // a context write to a QP that is not in reset is refused with no request,
  // so every unit keeps the context the QP was made ready with; the state
  // cannot leave reset meanwhile, because QP commands wait while busy
  assign qpc_guard = start_i && cmd_write && cmd_table == TblQpc && qpc_index_ok &&
      (cmd_targets != '0 || cmd_local);
  assign chk_pass = chk_valid_i && chk_state_i == QpReset;
  assign chk_fail = chk_valid_i && chk_state_i != QpReset;

  // bus handshakes
  assign accepted = cfg_req_valid_o & cfg_req_ready_i;
  assign rsp_valid = cfg_rsp_valid_i & AllUnits;
  always_comb begin
    if (start_i) begin
      req_valid_d = qpc_guard ? '0 : cmd_targets;
    end else if (chk_pass) begin
      req_valid_d = targets_q;
    end else begin
      req_valid_d = req_valid_q & ~cfg_req_ready_i;
    end
  end

  assign pending_d = (pending_q | accepted) & ~rsp_valid;

  always_comb begin
    rsp_err   = 1'b0;
    rsp_rdata = '0;
    rsp_load  = 1'b0;
    for (int u = 1; u < NumUnits; u++) begin
      if (rsp_valid[u]) begin
        rsp_err = rsp_err || cfg_rsp_i[u].err;
      end
      if (u == 32'(unit_q)) begin
        rsp_rdata = cfg_rsp_i[u].rdata;
        rsp_load  = busy_q && !write_q && rsp_valid[u] && !cfg_rsp_i[u].err;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      error_q     <= 1'b0;
      req_valid_q <= '0;
      pending_q   <= '0;
      unit_q      <= '0;
      write_q     <= 1'b0;
      table_q     <= '0;
    end else begin
      req_valid_q <= req_valid_d;
      pending_q   <= pending_d;
      if (start_i) begin
        unit_q  <= cmd_unit;
        write_q <= cmd_write;
        table_q <= cmd_table;
        busy_q  <= cmd_targets != '0 || local_qpc;
        error_q <= cmd_targets == '0 && !local_ok;
      end else if (busy_q) begin
        error_q <= error_q || rsp_err || chk_fail;
        if (req_valid_d == '0 && pending_d == '0 && psn_done && (!chk_wait_q || chk_fail)) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // state check through the QP state machine's read port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_req_q  <= 1'b0;
      chk_wait_q <= 1'b0;
      psn_keep_q <= 1'b0;
      targets_q  <= '0;
    end else begin
      if (qpc_guard) begin
        chk_req_q  <= 1'b1;
        chk_wait_q <= 1'b1;
        psn_keep_q <= qpc_write;
        targets_q  <= cmd_targets;
      end else begin
        if (chk_gnt_i) begin
          chk_req_q <= 1'b0;
        end
        if (chk_valid_i) begin
          chk_wait_q <= 1'b0;
        end
      end
    end
  end

  assign chk_req_o = chk_req_q;
  assign chk_qp_o  = QpW'(index_q);

  // starting PSN write in the cycle after the check, read through the
  // QP state machine's port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psn_we_q   <= 1'b0;
      psn_rd_q   <= 1'b0;
      psn_wait_q <= 1'b0;
    end else begin
      psn_we_q <= chk_pass && psn_keep_q;
      if (qpc_read) begin
        psn_rd_q   <= 1'b1;
        psn_wait_q <= 1'b1;
      end else begin
        if (psn_rd_gnt_i) begin
          psn_rd_q <= 1'b0;
        end
        if (psn_rd_valid_i) begin
          psn_wait_q <= 1'b0;
        end
      end
    end
  end

  assign psn_done = !psn_wait_q || psn_rd_valid_i;
  assign psn_we_o = psn_we_q;
  assign psn_wqp_o = QpW'(index_q);
  assign psn_wdata_o = '{
          rx: stage_q[QpcRxPsnWord][PsnW-1:0],
          tx: stage_q[QpcTxPsnWord][PsnW-1:0]
      };
  assign psn_rd_req_o = psn_rd_q;
  assign psn_rd_qp_o = QpW'(index_q);

  // staging words and index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      index_q <= '0;
    end else begin
      if (rsp_load) begin
        stage_q <= rsp_rdata;
      end else if (psn_rd_valid_i) begin
        stage_q <= '0;
        stage_q[QpcTxPsnWord] <= AxilDataW'(psn_rd_i.tx);
        stage_q[QpcRxPsnWord] <= AxilDataW'(psn_rd_i.rx);
      end else if (local_read) begin
        stage_q <= '0;
        for (int c = 0; c < NumCtrlStats; c++) begin
          stage_q[c] <= stat_q[c];
        end
      end else if (stage_we_i) begin
        stage_q[stage_word_i] <= merge(stage_q[stage_word_i], wdata_i, strb_i);
      end
      if (index_we_i) begin
        index_q <= CfgIndexW'(merge(AxilDataW'(index_q), wdata_i, strb_i));
      end
    end
  end

  function automatic logic [AxilDataW-1:0] merge(
      input logic [AxilDataW-1:0] old, input logic [AxilDataW-1:0] data, input logic [3:0] strb);
    logic [AxilDataW-1:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // controller statistics, saturating
  // increments are registered first to keep the error decisions off the adders
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_inc_q <= '0;
      stat_q     <= '0;
    end else begin
      stat_inc_q <= stat_inc_i;
      for (int c = 0; c < NumCtrlStats; c++) begin
        if (local_write) begin
          stat_q[c] <= stage_q[c];
        end else if (stat_inc_q[c] && stat_q[c] != '1) begin
          stat_q[c] <= stat_q[c] + 1'b1;
        end
      end
    end
  end

  // response watchdog for the assertion below
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_wait_q <= '0;
    end else if (req_valid_q != '0 || pending_q == '0) begin
      rsp_wait_q <= '0;
    end else if (rsp_wait_q != '1) begin
      rsp_wait_q <= rsp_wait_q + 1'b1;
    end
  end

  assign cfg_req_valid_o = req_valid_q;
  assign cfg_req_o = '{
          unit: unit_e'(unit_q),
          write: write_q,
          table_id: table_q,
          index: index_q,
          wdata: stage_q
      };

  assign busy_o = busy_q;
  assign error_o = error_q;
  assign cmd_o = AxilDataW'({table_q, unit_q, 2'b00, write_q, 1'b0});
  assign stage_o = stage_q;
  assign index_o = index_q;

  `LUG_ASSERT(start_when_idle, start_i |-> !busy_q)
  `LUG_ASSERT(no_stage_write_busy, busy_q |-> !stage_we_i && !index_we_i)
  `LUG_ASSERT(unit_zero_unused, !cfg_req_valid_o[UnitCtrl])
  `LUG_ASSERT(req_stable, (cfg_req_valid_o & ~cfg_req_ready_i) != '0 |=> $stable(cfg_req_o))
  `LUG_ASSERT(valid_held, (cfg_req_valid_o & ~cfg_req_ready_i) != '0 |=> (cfg_req_valid_o & $past
                          (cfg_req_valid_o & ~cfg_req_ready_i)) == $past
                          (cfg_req_valid_o & ~cfg_req_ready_i))
  `LUG_ASSERT(rsp_expected, (rsp_valid & ~(pending_q | accepted)) == '0)
  `LUG_ASSERT(rsp_within_64, 32'(rsp_wait_q) <= 64)
  `LUG_ASSERT(busy_has_work, busy_q |-> req_valid_q != '0 || pending_q != '0 || psn_we_q ||
                             psn_wait_q || chk_wait_q)
  `LUG_ASSERT(chk_busy, chk_wait_q |-> busy_q)
  `LUG_ASSERT(chk_gnt_expected, chk_gnt_i |-> chk_req_q)
  `LUG_ASSERT(chk_rd_expected, chk_valid_i |-> chk_wait_q && !chk_req_q)
  `LUG_ASSERT(psn_write_busy, psn_we_q |-> busy_q)
  `LUG_ASSERT(psn_rd_expected, psn_rd_valid_i |-> psn_wait_q && !psn_rd_q)
  `LUG_ASSERT(psn_gnt_expected, psn_rd_gnt_i |-> psn_rd_q)
  `LUG_COVER(qpc_local_read, psn_rd_valid_i)
  `LUG_COVER(broadcast, start_i && cmd_targets == AllUnits)
  `LUG_COVER(qpc_refused, chk_fail)
  `LUG_COVER(slow_answer, 32'(rsp_wait_q) > 32)

endmodule
