module tb;
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tb_pkg::*;
  import lug_tb_cfg_pkg::*;

  localparam int Ports = 2;

  typedef enum int {
    UnitNormal,
    UnitLate,
    UnitMute,
    UnitExtra
  } unit_mode_e;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;

  lug_tb_watchdog #(.DefaultCycles(100_000)) u_watchdog (.clk_i(clk));

  logic [Ports-1:0] req_valid;
  logic [Ports-1:0] req_ready;
  cfg_req_t req;
  logic [Ports-1:0] rsp_valid;
  cfg_rsp_t [Ports-1:0] rsp;

  lug_tb_cfg_driver #(
      .Ports(Ports),
      .Name ("cfg")
  ) u_cfg (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_req_valid_o(req_valid),
      .cfg_req_ready_i(req_ready),
      .cfg_req_o      (req),
      .cfg_rsp_valid_i(rsp_valid),
      .cfg_rsp_i      (rsp)
  );

  logic [3:0] quiet_in = '0;

  lug_tb_reset_quiet #(
      .Width(4),
      .Name ("quiet")
  ) u_quiet (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .quiet_i(quiet_in)
  );

  // table units: rows kept per port, random ready, in-order answers after a
  // drawn delay; table 0xee answers with an error
  unit_mode_e mode = UnitNormal;
  bit ready_in_reset = 0;
  lug_tb_rng unit_rng = new(64'd33);
  logic [CfgRowW-1:0] rows[Ports][int];
  cfg_req_t taken[Ports][$];
  longint due[Ports][$];
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      rsp_valid[port] <= 1'b0;
      if (!rst_n) begin
        req_ready[port] <= ready_in_reset;
        taken[port].delete();
        due[port].delete();
        continue;
      end
      if (req_valid[port] && req_ready[port]) begin
        taken[port].push_back(req);
        case (mode)
          UnitLate: due[port].push_back(cycle + 70);
          UnitMute: due[port].push_back(cycle + 1_000_000);
          default:  due[port].push_back(cycle + 1 + longint'(unit_rng.below(40)));
        endcase
      end
      if (due[port].size() != 0 && cycle >= due[port][0]) begin
        automatic cfg_req_t item = taken[port].pop_front();
        automatic int key = int'({item.table_id, 12'(item.index)});
        void'(due[port].pop_front());
        rsp_valid[port] <= 1'b1;
        rsp[port].err   <= item.table_id == 8'hee;
        rsp[port].rdata <= '0;
        if (item.write) rows[port][key] = item.wdata;
        else if (rows[port].exists(key)) rsp[port].rdata <= rows[port][key];
      end else if (mode == UnitExtra && port == 1) begin
        rsp_valid[port] <= 1'b1;
        rsp[port] <= '0;
        mode = UnitNormal;
      end
      req_ready[port] <= unit_rng.below(3) != 0;
    end
  end

  // answers of posted requests, in order per port
  class recorder extends lug_tb_cfg_listener;
    int tags[Ports][$];
    logic [CfgRowW-1:0] data[Ports][$];

    virtual function void answer(int port, int tag, cfg_rsp_t rsp);
      tags[port].push_back(tag);
      data[port].push_back(rsp.rdata);
    endfunction
  endclass

  recorder answers = new();

  function automatic cfg_req_t request(bit write, logic [CfgTableW-1:0] table_id, int index,
                                       logic [CfgRowW-1:0] wdata);
    cfg_req_t item = '0;
    item.unit = UnitCc;
    item.write = write;
    item.table_id = table_id;
    item.index = CfgIndexW'(index);
    item.wdata = wdata;
    return item;
  endfunction

  function automatic int row_value(int index);
    return 'h1000 + index;
  endfunction

  task automatic expect_violation(string what, int unsigned counted);
    if (u_cfg.log.count != counted + 1)
      fail($sformatf("%s: %0d violations counted, expected 1", what, u_cfg.log.count - counted));
  endtask

  initial begin
    bit err;
    logic [CfgRowW-1:0] row;
    int unsigned counted;

    u_cfg.listener = answers;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // blocking accesses on both ports
    for (int index = 0; index < 20; index++)
    u_cfg.write_row(index % Ports, UnitCc, TblQpc, index, CfgRowW'(row_value(index)));
    for (int index = 0; index < 20; index++)
    u_cfg.expect_row(index % Ports, UnitCc, TblQpc, index, CfgRowW'(row_value(index)));
    u_cfg.write_row(0, UnitCc, 8'hee, 0, '0, 1'b1);

    // pipelined requests, answered in order
    u_cfg.max_outstanding = 4;
    u_cfg.offer_ppm = 700_000;
    for (int index = 0; index < 20; index++)
    u_cfg.post(1, request(1'b0, TblQpc, index - index % 2 + 1, '0), index);
    u_cfg.wait_idle();
    if (answers.tags[1].size() != 20) fail($sformatf("%0d answers", answers.tags[1].size()));
    for (int index = 0; index < answers.tags[1].size(); index++) begin
      if (answers.tags[1][index] != index)
        fail($sformatf("answer %0d has tag %0d", index, answers.tags[1][index]));
      if (answers.data[1][index] != CfgRowW'(row_value(index - index % 2 + 1)))
        fail($sformatf("answer %0d carries %h", index, answers.data[1][index]));
    end
    u_cfg.max_outstanding = 1;
    u_cfg.offer_ppm = 1_000_000;

    // violations are counted, not fatal, from here
    u_cfg.log.fatal = 0;
    u_quiet.log.fatal = 0;

    counted = u_cfg.log.count;
    mode = UnitLate;
    u_cfg.access(0, UnitCc, 1'b0, TblQpc, 1, '0, err, row);
    expect_violation("late answer", counted);
    if (u_cfg.log.last_message.substr(0, 5) != "port 0")
      fail($sformatf("late answer reported as: %s", u_cfg.log.last_message));

    counted = u_cfg.log.count;
    mode = UnitMute;
    u_cfg.access(1, UnitCc, 1'b0, TblQpc, 2, '0, err, row);
    expect_violation("no answer", counted);
    if (!err) fail("an access with no answer returned without the error flag");

    counted = u_cfg.log.count;
    mode = UnitExtra;
    repeat (10) @(posedge clk);
    expect_violation("response with no request", counted);

    // a request posted in reset waits for the reset to end
    rst_n <= 1'b0;
    counted = u_cfg.log.count;
    ready_in_reset = 1;
    quiet_in = 4'b0100;
    repeat (4) @(posedge clk);
    if (u_cfg.log.count < counted + 3) fail("ready in reset not counted");
    if (u_quiet.log.count < 3) fail("quiet checker missed a valid in reset");
    ready_in_reset = 0;
    quiet_in = '0;
    @(posedge clk);
    mode = UnitNormal;
    u_cfg.post(0, request(1'b0, TblQpc, 4, '0), 99);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    u_cfg.wait_idle();
    if (answers.tags[0].size() != 1 || answers.tags[0][0] != 99)
      fail("a request posted in reset was not answered after it");

    $display("requests %0d, answers %0d, longest wait %0d cycles, violations %0d", u_cfg.requests,
             u_cfg.answers, u_cfg.longest_wait, u_cfg.log.count);
    finish_test();
  end

endmodule
