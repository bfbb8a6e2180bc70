module lug_tb_cfg_driver
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tb_pkg::*;
  import lug_tb_cfg_pkg::*;
#(
    parameter int Ports = 1,
    parameter string Name = "cfg",
    parameter int AnswerCycles = 64,
    parameter bit SelfClocked = 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic     [Ports-1:0] cfg_req_valid_o,
    input  logic     [Ports-1:0] cfg_req_ready_i,
    output cfg_req_t             cfg_req_o,
    input  logic     [Ports-1:0] cfg_rsp_valid_i,
    input  cfg_rsp_t [Ports-1:0] cfg_rsp_i
);

  typedef struct {
    int       port;
    int       tag;
    cfg_req_t req;
    longint   taken_at;
  } request_t;

  typedef struct {
    bit                 err;
    logic [CfgRowW-1:0] rdata;
  } answer_t;

  lug_tb_log log = new(Name);
  lug_tb_rng rng = new(64'd5);
  lug_tb_cfg_listener listener;

  // settings
  bit check_reset_quiet = 1;
  int max_outstanding = 1;
  int unsigned offer_ppm = 1_000_000;

  // statistics
  longint requests = 0;
  longint answers = 0;
  longint longest_wait = 0;

  longint cycle = 0;
  request_t waiting[$];
  request_t open[Ports][$];
  answer_t done[int];
  // tags from 2^30 up belong to blocking accesses
  int next_tag = 1 << 30;
  bit offered = 0;
  int offered_port;

  // queue a request; its answer goes to the listener with this tag
  function automatic void post(int port, cfg_req_t req, int tag);
    request_t item;
    item.port = port;
    item.tag = tag;
    item.req = req;
    item.taken_at = -1;
    waiting.push_back(item);
  endfunction

  // drops the requests not yet offered
  function automatic void flush();
    waiting.delete();
  endfunction

  function automatic int queued();
    return waiting.size();
  endfunction

  function automatic int outstanding();
    int total = waiting.size();
    for (int port = 0; port < Ports; port++) total += open[port].size();
    return total;
  endfunction

  task automatic wait_idle();
    while (outstanding() != 0) @(posedge clk_i);
  endtask

  // one blocking access
  task automatic access (int port, unit_e unit, bit write, logic [CfgTableW-1:0] table_id,
                         int index, logic [CfgRowW-1:0] wdata, output bit err,
                         output logic [CfgRowW-1:0] rdata);
    cfg_req_t req = '0;
    int tag = next_tag++;
    longint posted_at = cycle;
    req.unit = unit;
    req.write = write;
    req.table_id = table_id;
    req.index = CfgIndexW'(index);
    req.wdata = wdata;
    post(port, req, tag);
    while (!done.exists(
        tag
    )) begin
      @(posedge clk_i);
      if (!rst_ni) begin
        foreach (waiting[index])
        if (waiting[index].tag == tag) begin
          waiting.delete(index);
          break;
        end
        err   = 1'b1;
        rdata = '0;
        return;
      end
    end
    err   = done[tag].err;
    rdata = done[tag].rdata;
    done.delete(tag);
  endtask

  task automatic write_row(int port, unit_e unit, logic [CfgTableW-1:0] table_id, int index,
                           logic [CfgRowW-1:0] wdata, bit expect_err = 0);
    bit err;
    logic [CfgRowW-1:0] rdata;
    access (port, unit, 1'b1, table_id, index, wdata, err, rdata);
    if (err !== expect_err)
      log.error($sformatf(
                "write of table %02h index %0d: error flag %0b, expected %0b",
                table_id,
                index,
                err,
                expect_err
                ));
  endtask

  task automatic read_row(int port, unit_e unit, logic [CfgTableW-1:0] table_id, int index,
                          output logic [CfgRowW-1:0] rdata, input bit expect_err = 0);
    bit err;
    access (port, unit, 1'b0, table_id, index, '0, err, rdata);
    if (err !== expect_err)
      log.error($sformatf(
                "read of table %02h index %0d: error flag %0b, expected %0b",
                table_id,
                index,
                err,
                expect_err
                ));
  endtask

  // compares only the bits set in mask
  task automatic expect_row(int port, unit_e unit, logic [CfgTableW-1:0] table_id, int index,
                            logic [CfgRowW-1:0] expected, logic [CfgRowW-1:0] mask = '1);
    logic [CfgRowW-1:0] rdata;
    read_row(port, unit, table_id, index, rdata);
    if (((rdata ^ expected) & mask) != '0)
      log.error($sformatf(
                "table %02h index %0d reads %h, expected %h under mask %h",
                table_id,
                index,
                rdata,
                expected,
                mask
                ));
  endtask

  function automatic void take_answer(int port);
    request_t item;
    answer_t  result;
    if (open[port].size() == 0) begin
      log.error($sformatf("port %0d: response with no request open", port));
      return;
    end
    item = open[port].pop_front();
    if (cycle - item.taken_at > longint'(AnswerCycles))
      log.error($sformatf(
                "port %0d table %02h index %0d: answered %0d cycles after it was taken",
                port,
                item.req.table_id,
                item.req.index,
                cycle - item.taken_at
                ));
    if (cycle - item.taken_at > longest_wait) longest_wait = cycle - item.taken_at;
    if ($isunknown(cfg_rsp_i[port].err))
      log.error($sformatf("port %0d: unknown error flag in the response", port));
    answers++;
    result.err   = cfg_rsp_i[port].err;
    result.rdata = cfg_rsp_i[port].rdata;
    if (item.tag >= (1 << 30)) done[item.tag] = result;
    else if (listener != null) listener.answer(port, item.tag, cfg_rsp_i[port]);
  endfunction

  always @(posedge clk_i) cycle <= cycle + 1;

  // A testbench that checks answers against a model it updates in its own
  // clocked process sets SelfClocked to 0 and calls step there once a cycle,
  // so the answer is seen at a fixed point of that process.
  always @(posedge clk_i) if (SelfClocked) step();

  function automatic void step();
    if (!rst_ni) begin
      if (check_reset_quiet && (|{cfg_req_ready_i, cfg_rsp_valid_i}) === 1'b1)
        log.error("cfg_req_ready or cfg_rsp_valid not low in reset");
      cfg_req_valid_o <= '0;
      offered = 0;
      for (int port = 0; port < Ports; port++) open[port].delete();
    end else begin
      for (int port = 0; port < Ports; port++) if (cfg_rsp_valid_i[port]) take_answer(port);

      // a request open past its bound fails and is closed with an error
      for (int port = 0; port < Ports; port++)
      if (open[port].size() != 0 && cycle - open[port][0].taken_at >= longint'(AnswerCycles) + 16) begin
        automatic request_t item = open[port].pop_front();
        log.error(
            $sformatf(
            "port %0d table %02h index %0d: no answer", port, item.req.table_id, item.req.index));
        if (item.tag >= (1 << 30)) done[item.tag] = '{err: 1'b1, rdata: '0};
      end

      if (offered && cfg_req_ready_i[offered_port]) begin
        automatic request_t item = waiting.pop_front();
        item.taken_at = cycle;
        open[offered_port].push_back(item);
        offered = 0;
        requests++;
      end
      if (!offered && waiting.size() != 0 &&
          open[waiting[0].port].size() < max_outstanding && rng.below(
              1_000_000
          ) < offer_ppm) begin
        offered = 1;
        offered_port = waiting[0].port;
      end
      cfg_req_valid_o <= '0;
      if (offered) begin
        cfg_req_valid_o[offered_port] <= 1'b1;
        cfg_req_o <= waiting[0].req;
      end
    end
  endfunction

  initial cfg_req_o = '0;

endmodule
