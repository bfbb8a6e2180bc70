`include "lug_assert.svh"

module lug_cc
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_cc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic     [TsW-1:0] now_i,
    input glb_cfg_t           glb_i,

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    // only the kind, QP and length of a commit copy matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic     ack_evt_valid_i,
    output logic     ack_evt_ready_o,
    input  ack_evt_t ack_evt_i,

    output logic      gate_valid_o,
    input  logic      gate_ready_i,
    output gate_evt_t gate_o,

    output logic      path_evt_valid_o,
    input  logic      path_evt_ready_i,
    output path_evt_t path_evt_o
);

  localparam int unsigned Stages = 5;
  localparam int unsigned GateDepth = 8;
  localparam int unsigned PathDepth = 4;
  localparam logic [WindowW-1:0] AccumMax = WindowW'(1 << 24);

  typedef enum logic [2:0] {
    SelNone,
    SelCfgAged,
    SelQp,
    SelWheel,
    SelCmd,
    SelAck,
    SelCfg
  } sel_e;

  // slot phase: even cycles admit and read, odd cycles write
  logic odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q <= 1'b0;
    end else begin
      odd_q <= !odd_q;
    end
  end

  // pipeline registers; every stage keeps the whole operation and synthesis drops the fields
  // a stage does not read
  logic [Stages:1] s_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cc_op_t [Stages:1] s_op_q;
  cc_op_t acc_q;
  cc_op_t op5;
  /* verilator lint_on UNUSEDSIGNAL */

  // congestion profiles
  cc_profile_t [NumCcProfiles-1:0] profiles;

  // commit copies, consecutive data commands of one QP merged; a copy that can neither merge nor
  // load waits in the hold register, so the ready comes from a register
  logic acc_valid_q;
  logic acc_admit;
  logic acc_free;
  logic hold_valid_q;
  cc_op_t hold_q;
  logic cmd_take;
  logic cmd_counted;
  cc_op_t cmd_op;
  logic src_valid;
  cc_op_t src_op;
  logic src_merge;
  logic src_load;
  logic acc_valid_d;
  logic [QpW-1:0] acc_qp_d;

  assign cmd_ready_o = !hold_valid_q;
  assign cmd_take = cmd_valid_i && !hold_valid_q;
  assign cmd_counted = cmd_i.kind == CmdData || cmd_i.kind == CmdErr;

  always_comb begin
    cmd_op = '0;
    cmd_op.kind = (cmd_i.kind == CmdErr) ? CcOpErr : CcOpCmd;
    cmd_op.qp = cmd_i.qp;
    cmd_op.bytes = WindowW'(cmd_i.len);
  end

  // the hold register is older than the port
  assign src_valid = hold_valid_q || (cmd_take && cmd_counted);
  assign src_op = hold_valid_q ? hold_q : cmd_op;
  assign acc_free = !acc_valid_q || acc_admit;
  assign src_merge = src_valid && acc_valid_q && !acc_admit && acc_q.kind == CcOpCmd &&
      src_op.kind == CcOpCmd && src_op.qp == acc_q.qp && acc_q.bytes < AccumMax;
  assign src_load = src_valid && !src_merge && acc_free;
  assign acc_valid_d = src_load || (acc_valid_q && !acc_admit);
  assign acc_qp_d = src_load ? src_op.qp : acc_q.qp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q  <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      acc_valid_q  <= acc_valid_d;
      hold_valid_q <= src_valid && !src_merge && !src_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (src_load) begin
      acc_q <= src_op;
    end else if (src_merge) begin
      acc_q.bytes <= acc_q.bytes + src_op.bytes;
    end
    if (!hold_valid_q) begin
      hold_q <= cmd_op;
    end
  end

  // configuration operations
  logic cfg_op_pending;
  logic cfg_op_aged;
  logic [QpW-1:0] cfg_op_index;
  logic cfg_op_write;
  logic cfg_op_stats;
  logic [3:0] cfg_op_profile;
  logic [15:0] cfg_op_init_kb;
  logic cfg_done;
  logic [CfgRowW-1:0] cfg_done_rdata;
  qpc_t qpc_read;

  // admission: the operation of an even cycle is chosen in the odd cycle before it from what the
  // channels offer then, so every ready comes from a register
  logic admit_ok;
  logic gate_room;
  logic path_room;
  logic [3:0] gate_count;
  logic [2:0] path_count;
  logic [2:0] ops_in_flight;
  logic wheel_valid;
  logic wheel_ready;
  logic [QpW-1:0] wheel_qp;
  logic wheel_valid_next;
  logic [QpW-1:0] wheel_qp_next;
  logic ack_first_q;
  logic qp_op;
  logic qp_free;
  logic qp_ok;
  logic wheel_ok;
  logic acc_ok;
  logic ack_ok;
  logic cmd_pending_ack;
  logic cfg_ok;
  logic cfg_aged_ok;
  sel_e sel;
  sel_e sel_q;
  logic [QpW-1:0] admit_qp;
  logic [QpW-1:0] admit_qp_q;
  logic qp_take_q;
  logic admit;
  cc_op_t admit_op;

  // QPs that will be in S1 to S5 in the next cycle
  function automatic logic in_flight_next(input logic [QpW-1:0] qp, input logic [Stages:1] valid,
                                          input cc_op_t [Stages:1] ops);
    logic hit;
    hit = 1'b0;
    for (int s = 1; s < Stages; s++) begin
      hit |= valid[s] && ops[s].qp == qp;
    end
    return hit;
  endfunction

  function automatic logic in_flight(input logic [QpW-1:0] qp, input logic [Stages:1] valid,
                                     input cc_op_t [Stages:1] ops);
    logic hit;
    hit = 1'b0;
    for (int s = 1; s <= Stages; s++) begin
      hit |= valid[s] && ops[s].qp == qp;
    end
    return hit;
  endfunction

  always_comb begin
    ops_in_flight = '0;
    for (int s = 1; s <= Stages; s++) begin
      ops_in_flight += 3'(s_valid_q[s]);
    end
  end

  // every operation may raise two gate events and one path event; counted in the odd cycle, this
  // still holds in the even one because only S5 pushes
  assign gate_room = 32'(gate_count) + 2 * 32'(ops_in_flight) + 2 <= GateDepth;
  assign path_room = 32'(path_count) + 32'(ops_in_flight) + 1 <= PathDepth;
  assign admit_ok = odd_q && gate_room && path_room;

  // a commit copy taken before an acknowledgment of the same QP is applied first
  assign cmd_pending_ack = (acc_valid_q && acc_q.qp == ack_evt_i.qp) ||
      (hold_valid_q && hold_q.qp == ack_evt_i.qp) ||
      (cmd_take && cmd_counted && cmd_i.qp == ack_evt_i.qp);

  assign qp_op = qp_evt_i.state != QpError;
  assign qp_free = !qp_take_q;
  assign qp_ok = qp_evt_valid_i && qp_free && qp_op && !in_flight_next(
      qp_evt_i.qp, s_valid_q, s_op_q
  );
  assign wheel_ok = wheel_valid_next && !in_flight_next(wheel_qp_next, s_valid_q, s_op_q);
  assign acc_ok = acc_valid_d && !in_flight_next(acc_qp_d, s_valid_q, s_op_q);
  assign ack_ok = ack_evt_valid_i && !in_flight_next(
      ack_evt_i.qp, s_valid_q, s_op_q
  ) && !cmd_pending_ack;
  assign cfg_ok = cfg_op_pending && !in_flight_next(cfg_op_index, s_valid_q, s_op_q);
  assign cfg_aged_ok = cfg_ok && cfg_op_aged;

  always_comb begin
    sel = SelNone;
    admit_qp = ack_evt_i.qp;
    if (!admit_ok) begin
      sel = SelNone;
    end else if (cfg_aged_ok) begin
      sel = SelCfgAged;
      admit_qp = cfg_op_index;
    end else if (qp_ok) begin
      sel = SelQp;
      admit_qp = qp_evt_i.qp;
    end else if (wheel_ok) begin
      sel = SelWheel;
      admit_qp = wheel_qp_next;
    end else if (acc_ok && (!ack_first_q || !ack_ok)) begin
      sel = SelCmd;
      admit_qp = acc_qp_d;
    end else if (ack_ok) begin
      sel = SelAck;
    end else if (cfg_ok) begin
      sel = SelCfg;
      admit_qp = cfg_op_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= SelNone;
      qp_take_q <= 1'b0;
    end else begin
      sel_q <= sel;
      // errors wait for the marker on the command copy; the event itself changes nothing
      qp_take_q <= sel == SelQp || (qp_evt_valid_i && qp_free && !qp_op);
    end
  end

  always_ff @(posedge clk_i) begin
    admit_qp_q <= admit_qp;
  end

  assign admit = sel_q != SelNone;
  assign acc_admit = sel_q == SelCmd;
  assign wheel_ready = sel_q == SelWheel;
  assign qp_evt_ready_o = qp_take_q;
  assign ack_evt_ready_o = sel_q == SelAck;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_first_q <= 1'b0;
    end else if (sel_q == SelCmd) begin
      ack_first_q <= 1'b1;
    end else if (sel_q == SelAck) begin
      ack_first_q <= 1'b0;
    end
  end

  always_comb begin
    admit_op = '0;
    admit_op.kind = CcOpAck;
    admit_op.qp = admit_qp_q;
    admit_op.now = now_i;
    admit_op.ack = ack_evt_i;
    admit_op.cfg_write = cfg_op_write;
    admit_op.cfg_stats = cfg_op_stats;
    admit_op.cfg_profile = cfg_op_profile;
    admit_op.cfg_init_window_kb = cfg_op_init_kb;
    case (sel_q)
      SelQp: admit_op.kind = (qp_evt_i.state == QpReady) ? CcOpReady : CcOpReset;
      SelWheel: admit_op.kind = CcOpWheel;
      SelCmd: begin
        admit_op.kind  = acc_q.kind;
        admit_op.bytes = acc_q.bytes;
      end
      SelCfg, SelCfgAged: admit_op.kind = CcOpCfg;
      default: ;
    endcase
  end

  // per-QP rows, single port: reads on even cycles, write-backs on odd cycles
  logic row_we;
  cc_row_t row_write;
  logic [CcRowW-1:0] row_rdata;
  logic [NumQp-1:0] row_valid_q;
  logic s1_row_valid_q;

  lug_ram_sp #(
      .Depth(NumQp),
      .Width(CcRowW)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (admit || row_we),
      .we_i   (row_we),
      .addr_i (row_we ? s_op_q[Stages].qp : admit_qp_q),
      .wdata_i(row_write),
      .rdata_o(row_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
      s1_row_valid_q <= 1'b0;
    end else begin
      if (row_we) begin
        row_valid_q[s_op_q[Stages].qp] <= 1'b1;
      end
      if (admit) begin
        s1_row_valid_q <= row_valid_q[admit_qp_q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= '0;
    end else begin
      s_valid_q <= {s_valid_q[Stages-1:1], admit};
    end
  end

  always_ff @(posedge clk_i) begin
    s_op_q <= {s_op_q[Stages-1:1], admit_op};
  end

  // stages 1 to 4: the window law
  cc_row_t row1;
  cc_profile_t prof1;
  cc_row_t s5_row_q;
  logic [15:0] s5_min_kb_q;
  logic [15:0] s5_max_kb_q;
  logic [15:0] s5_init_kb_q;
  logic s5_pace_enable_q;
  logic [WindowW-1:0] s5_in_flight_q;
  logic [RttW-1:0] s5_srtt_q;
  logic [RttW-1:0] s5_min_rtt_q;
  logic [WindowW-1:0] s5_window_q;
  logic s5_decreased_q;
  logic s5_increased_q;
  logic [TsW-1:0] s5_next_send_q;
  logic [FracW-1:0] s5_ecn_frac_q;

  assign row1  = s1_row_valid_q ? cc_row_t'(row_rdata) : '0;
  assign prof1 = profiles[row1.profile];

  lug_cc_law u_law (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ops_i           (s_op_q[4:1]),
      .row_i           (row1),
      .prof_i          (prof1),
      .s5_row_o        (s5_row_q),
      .s5_min_kb_o     (s5_min_kb_q),
      .s5_max_kb_o     (s5_max_kb_q),
      .s5_init_kb_o    (s5_init_kb_q),
      .s5_pace_enable_o(s5_pace_enable_q),
      .s5_in_flight_o  (s5_in_flight_q),
      .s5_srtt_o       (s5_srtt_q),
      .s5_min_rtt_o    (s5_min_rtt_q),
      .s5_window_o     (s5_window_q),
      .s5_decreased_o  (s5_decreased_q),
      .s5_increased_o  (s5_increased_q),
      .s5_next_send_o  (s5_next_send_q),
      .s5_ecn_frac_o   (s5_ecn_frac_q)
  );

  // stage 5: clamp, gates and write-back
  logic [WindowW-1:0] window_min5;
  logic [WindowW-1:0] window_max5;
  logic [WindowW-1:0] window_clamped5;
  logic [WindowW-1:0] init_window5;
  logic ready5;
  logic pace_closed5;
  logic gate_push_window;
  logic gate_push_pacer;
  gate_evt_t gate_window;
  gate_evt_t gate_pacer;
  logic wheel_insert;
  logic [TsW-1:0] wheel_time;
  logic path_push;
  path_evt_t path_evt;
  logic count_ack;
  logic count_cmd;

  assign op5 = s_op_q[Stages];
  assign window_min5 = WindowW'(s5_min_kb_q) << 10;
  assign window_max5 = WindowW'(s5_max_kb_q) << 10;
  assign init_window5 = WindowW'((s5_row_q.init_window_kb != '0) ? s5_row_q.init_window_kb :
                                  s5_init_kb_q) << 10;
  assign ready5 = s5_row_q.state == QpReady;
  assign pace_closed5 = psn_like_later(s5_next_send_q, op5.now);

  function automatic logic [WindowW-1:0] clamp(input logic [WindowW-1:0] value,
                                               input logic [WindowW-1:0] low,
                                               input logic [WindowW-1:0] high);
    if (value > high) begin
      return high;
    end else if (value < low) begin
      return low;
    end
    return value;
  endfunction

  assign window_clamped5 = clamp(s5_window_q, window_min5, window_max5);

  always_comb begin
    qpc_read = '0;
    qpc_read.cc_profile = s5_row_q.profile;
    qpc_read.init_window_kb = s5_row_q.init_window_kb;
  end

  always_comb begin
    row_write = s5_row_q;
    row_we = 1'b0;
    gate_push_window = 1'b0;
    gate_push_pacer = 1'b0;
    gate_window = '{qp: op5.qp, gate: GateWindow, open: 1'b1};
    gate_pacer = '{qp: op5.qp, gate: GatePacer, open: 1'b1};
    wheel_insert = 1'b0;
    wheel_time = s5_next_send_q;
    path_push = 1'b0;
    path_evt = '{
        qp: op5.qp,
        path: op5.ack.path,
        kind: PathEvtEcn,
        weight: (s5_ecn_frac_q > FracW'(255)) ? 8'd255 : 8'(s5_ecn_frac_q)
    };
    cfg_done = 1'b0;
    cfg_done_rdata = '0;
    count_ack = 1'b0;
    count_cmd = 1'b0;

    if (s_valid_q[Stages]) begin
      case (op5.kind)
        CcOpAck: begin
          if (ready5) begin
            row_we = 1'b1;
            count_ack = 1'b1;
            row_write.in_flight = s5_in_flight_q;
            row_write.srtt = s5_srtt_q;
            row_write.min_rtt = s5_min_rtt_q;
            row_write.window = window_clamped5;
            if (s5_decreased_q) begin
              row_write.last_decrease = op5.now;
            end
            path_push = op5.ack.path_valid && op5.ack.ecn_count != '0;
          end
        end
        CcOpCmd: begin
          if (ready5) begin
            row_we = 1'b1;
            count_cmd = 1'b1;
            row_write.in_flight = s5_in_flight_q;
            if (s5_pace_enable_q) begin
              row_write.next_send = s5_next_send_q;
              if (pace_closed5 && s5_row_q.pacer_open) begin
                row_write.pacer_open = 1'b0;
                gate_push_pacer = 1'b1;
                gate_pacer.open = 1'b0;
              end
              if (pace_closed5 && !s5_row_q.linked) begin
                row_write.linked = 1'b1;
                wheel_insert = 1'b1;
              end
            end
          end
        end
        CcOpErr: begin
          // the QP is released; no gate moves from here on
          row_we = 1'b1;
          row_write.in_flight = '0;
          row_write.state = QpError;
        end
        CcOpWheel: begin
          if (s5_row_q.linked) begin
            row_we = 1'b1;
            if (ready5 && psn_like_later(s5_row_q.next_send, op5.now)) begin
              wheel_insert = 1'b1;
              wheel_time   = s5_row_q.next_send;
            end else begin
              row_write.linked = 1'b0;
              if (ready5 && !s5_row_q.pacer_open) begin
                row_write.pacer_open = 1'b1;
                gate_push_pacer = 1'b1;
              end
            end
          end
        end
        CcOpReady: begin
          row_we = 1'b1;
          row_write.state = QpReady;
          row_write.window = clamp(init_window5, window_min5, window_max5);
          row_write.in_flight = '0;
          row_write.srtt = '0;
          row_write.min_rtt = '0;
          row_write.last_decrease = op5.now;
          row_write.next_send = op5.now;
          row_write.window_open = 1'b1;
          row_write.pacer_open = 1'b1;
        end
        CcOpReset: begin
          row_we = 1'b1;
          row_write.state = QpReset;
        end
        default: begin
          cfg_done = 1'b1;
          if (op5.cfg_stats) begin
            cfg_done_rdata[31:0]   = s5_row_q.window;
            cfg_done_rdata[63:32]  = s5_row_q.in_flight;
            cfg_done_rdata[95:64]  = 32'(s5_row_q.srtt);
            cfg_done_rdata[127:96] = 32'(s5_row_q.min_rtt);
          end else if (op5.cfg_write) begin
            row_we = 1'b1;
            row_write.profile = op5.cfg_profile;
            row_write.init_window_kb = op5.cfg_init_window_kb;
          end else begin
            cfg_done_rdata[$bits(qpc_t)-1:0] = qpc_read;
          end
        end
      endcase

      // window gate, reported on change only; the scheduler starts a ready QP with it open
      if (row_we && row_write.state == QpReady && op5.kind != CcOpWheel) begin
        if ((row_write.in_flight < row_write.window) !=
            (op5.kind == CcOpReady || s5_row_q.window_open)) begin
          row_write.window_open = row_write.in_flight < row_write.window;
          gate_push_window = 1'b1;
          gate_window.open = row_write.window_open;
        end
      end
    end
  end

  // gate and path events
  logic gate_push_ready;
  logic gate_second_q;
  gate_evt_t gate_second_data_q;
  logic [1:0] gate_pushes;
  logic gate_push;
  gate_evt_t gate_push_data;

  // an operation that moves both gates hands the pacer event over one cycle later
  assign gate_pushes = 2'(gate_push_window) + 2'(gate_push_pacer);
  assign gate_push = gate_second_q || gate_push_window || gate_push_pacer;
  assign gate_push_data = gate_second_q ? gate_second_data_q :
      (gate_push_window ? gate_window : gate_pacer);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_second_q <= 1'b0;
    end else begin
      gate_second_q <= gate_pushes == 2'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    gate_second_data_q <= gate_pacer;
  end

  lug_fifo #(
      .Depth(GateDepth),
      .Width($bits(gate_evt_t))
  ) u_gate_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(gate_push),
      .push_ready_o(gate_push_ready),
      .push_data_i (gate_push_data),
      .pop_valid_o (gate_valid_o),
      .pop_ready_i (gate_ready_i),
      .pop_data_o  (gate_o),
      .count_o     (gate_count)
  );

  logic path_push_ready;

  lug_fifo #(
      .Depth(PathDepth),
      .Width($bits(path_evt_t))
  ) u_path_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(path_push),
      .push_ready_o(path_push_ready),
      .push_data_i (path_evt),
      .pop_valid_o (path_evt_valid_o),
      .pop_ready_i (path_evt_ready_i),
      .pop_data_o  (path_evt_o),
      .count_o     (path_count)
  );

  // pacer wheel
  lug_cc_wheel u_wheel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_i        (now_i),
      .odd_i        (odd_q),
      .insert_i     (wheel_insert),
      .insert_qp_i  (op5.qp),
      .insert_time_i(wheel_time),
      .op_valid_o   (wheel_valid),
      .op_ready_i   (wheel_ready),
      .op_qp_o      (wheel_qp),
      .op_valid_d_o (wheel_valid_next),
      .op_qp_d_o    (wheel_qp_next)
  );

  // configuration bus, profiles and unit counters
  lug_cc_cfg u_cfg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .odd_i          (odd_q),
      .cfg_req_valid_i(cfg_req_valid_i),
      .cfg_req_ready_o(cfg_req_ready_o),
      .cfg_req_i      (cfg_req_i),
      .cfg_rsp_valid_o(cfg_rsp_valid_o),
      .cfg_rsp_o      (cfg_rsp_o),
      .op_pending_o   (cfg_op_pending),
      .op_aged_o      (cfg_op_aged),
      .op_index_o     (cfg_op_index),
      .op_write_o     (cfg_op_write),
      .op_stats_o     (cfg_op_stats),
      .op_profile_o   (cfg_op_profile),
      .op_init_kb_o   (cfg_op_init_kb),
      .op_taken_i     (sel_q == SelCfg || sel_q == SelCfgAged),
      .done_i         (cfg_done),
      .done_rdata_i   (cfg_done_rdata),
      .profiles_o     (profiles),
      .count_ack_i    (count_ack),
      .count_cmd_i    (count_cmd),
      .count_gate_i   (gate_push),
      .count_dec_i    (count_ack && s5_decreased_q),
      .count_inc_i    (count_ack && s5_increased_q),
      .count_path_i   (path_push)
  );

  // the global settings carry nothing for this unit
  logic unused_glb;
  assign unused_glb = ^glb_i;

  `LUG_ASSERT(granted_ack_offered, sel_q != SelAck || ack_evt_valid_i)
  `LUG_ASSERT(granted_qp_offered, !qp_take_q || qp_evt_valid_i)
  `LUG_ASSERT(wheel_as_predicted, sel_q != SelWheel || (wheel_valid && wheel_qp == admit_qp_q))
  `LUG_ASSERT(acc_as_predicted, sel_q != SelCmd || (acc_valid_q && acc_q.qp == admit_qp_q))
  `LUG_ASSERT(
      cfg_as_predicted,
      !(sel_q == SelCfg || sel_q == SelCfgAged) || (cfg_op_pending && cfg_op_index == admit_qp_q))
  `LUG_ASSERT_HANDSHAKE(ack_offer_held, ack_evt_valid_i, ack_evt_ready_o, ack_evt_i)
  `LUG_ASSERT_HANDSHAKE(qp_offer_held, qp_evt_valid_i, qp_evt_ready_o, qp_evt_i)
  `LUG_ASSERT(write_on_odd, !row_we || odd_q)
  `LUG_ASSERT(admit_on_even, !admit || !odd_q)
  `LUG_ASSERT(one_op_per_qp, !admit || !in_flight(admit_op.qp, s_valid_q, s_op_q))
  `LUG_ASSERT(gate_taken, !gate_push || gate_push_ready)
  `LUG_ASSERT(path_taken, !path_push || path_push_ready)
  `LUG_ASSERT(no_second_gate_clash, !(gate_second_q && (gate_push_window || gate_push_pacer)))
  `LUG_ASSERT(
      acked_within_flight,
      !(s_valid_q[Stages] && op5.kind == CcOpAck && ready5) || s5_in_flight_q <= s5_row_q.in_flight)
  `LUG_ASSERT_HANDSHAKE(gate_hold, gate_valid_o, gate_ready_i, gate_o)
  `LUG_ASSERT_HANDSHAKE(path_hold, path_evt_valid_o, path_evt_ready_i, path_evt_o)
  `LUG_ASSERT_KNOWN(gate_valid_known, gate_valid_o)
  `LUG_COVER(window_decrease, count_ack && s5_decreased_q)
  `LUG_COVER(pacer_closes, gate_push_pacer && !gate_pacer.open)
  `LUG_COVER(window_closes, gate_push_window && !gate_window.open)

endmodule
