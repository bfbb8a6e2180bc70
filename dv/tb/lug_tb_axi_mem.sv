module lug_tb_axi_mem
  import lug_tb_pkg::*;
  import lug_tb_axi_pkg::*;
#(
    parameter int DataW = 256,
    parameter int IdW = 4,
    parameter int AddrW = 64,
    parameter string Name = "axi mem",
    parameter bit [63:0] Seed = 64'd1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  IdW-1:0] s_axi_awid_i,
    input  logic [AddrW-1:0] s_axi_awaddr_i,
    input  logic [      7:0] s_axi_awlen_i,
    input  logic [      2:0] s_axi_awsize_i,
    input  logic [      1:0] s_axi_awburst_i,
    input  logic [      3:0] s_axi_awcache_i,
    input  logic [      2:0] s_axi_awprot_i,
    input  logic             s_axi_awvalid_i,
    output logic             s_axi_awready_o,

    input  logic [  DataW-1:0] s_axi_wdata_i,
    input  logic [DataW/8-1:0] s_axi_wstrb_i,
    input  logic               s_axi_wlast_i,
    input  logic               s_axi_wvalid_i,
    output logic               s_axi_wready_o,

    output logic [IdW-1:0] s_axi_bid_o,
    output logic [    1:0] s_axi_bresp_o,
    output logic           s_axi_bvalid_o,
    input  logic           s_axi_bready_i,

    input  logic [  IdW-1:0] s_axi_arid_i,
    input  logic [AddrW-1:0] s_axi_araddr_i,
    input  logic [      7:0] s_axi_arlen_i,
    input  logic [      2:0] s_axi_arsize_i,
    input  logic [      1:0] s_axi_arburst_i,
    input  logic [      3:0] s_axi_arcache_i,
    input  logic [      2:0] s_axi_arprot_i,
    input  logic             s_axi_arvalid_i,
    output logic             s_axi_arready_o,

    output logic [  IdW-1:0] s_axi_rid_o,
    output logic [DataW-1:0] s_axi_rdata_o,
    output logic [      1:0] s_axi_rresp_o,
    output logic             s_axi_rlast_o,
    output logic             s_axi_rvalid_o,
    input  logic             s_axi_rready_i
);

  localparam int StrbW = DataW / 8;
  localparam int MaxSize = $clog2(StrbW);

  typedef struct {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;
  } write_beat_t;

  lug_tb_mem_store store = new();
  lug_tb_axi_mem_cfg cfg = new();
  lug_tb_log log = new(Name);
  lug_tb_rng rng = new(Seed);
  bit check_reset_quiet = 1;

  lug_tb_axi_error_rule error_rules[$];
  lug_tb_axi_burst write_bursts[$];
  write_beat_t write_beats[$];
  lug_tb_axi_burst write_responses[$];
  lug_tb_axi_burst reads[$];
  lug_tb_axi_burst b_current;
  lug_tb_axi_burst r_current;

  longint cycle = 0;
  longint serial = 0;
  longint write_count = 0;
  longint read_count = 0;
  longint write_beat_count = 0;
  longint read_beat_count = 0;
  longint errors_injected = 0;
  longint reads_out_of_order = 0;
  longint writes_out_of_order = 0;
  int max_reads_outstanding = 0;
  int max_writes_outstanding = 0;

  // backdoor access
  function automatic void backdoor_write(longint unsigned address, byte unsigned values[]);
    store.write_bytes(address, values);
  endfunction

  function automatic void backdoor_read(longint unsigned address, int length,
                                        ref byte unsigned values[]);
    store.read_bytes(address, length, values);
  endfunction

  function automatic void add_error(bit is_write, longint unsigned low, longint unsigned high,
                                    int nth, bit [1:0] resp = RespSlverr);
    lug_tb_axi_error_rule rule = new();
    rule.is_write = is_write;
    rule.low = low;
    rule.high = high;
    rule.nth = nth;
    rule.resp = resp;
    error_rules.push_back(rule);
  endfunction

  function automatic int writes_outstanding();
    return write_bursts.size() + write_responses.size();
  endfunction

  function automatic bit idle();
    return write_bursts.size() == 0 && write_beats.size() == 0 &&
        write_responses.size() == 0 && reads.size() == 0;
  endfunction

  function automatic void check_idle();
    if (!idle())
      log.error($sformatf(
                "not idle: %0d write bursts, %0d write beats, %0d responses, %0d reads",
                write_bursts.size(),
                write_beats.size(),
                write_responses.size(),
                reads.size()
                ));
  endfunction

  function automatic string report();
    return $sformatf(
        {
          "%s writes %0d (%0d beats) reads %0d (%0d beats) errors injected %0d ",
          "reads out of order %0d writes out of order %0d ",
          "max outstanding reads %0d writes %0d"
        },
        Name,
        write_count,
        write_beat_count,
        read_count,
        read_beat_count,
        errors_injected,
        reads_out_of_order,
        writes_out_of_order,
        max_reads_outstanding,
        max_writes_outstanding
    );
  endfunction

  // address phase
  function automatic lug_tb_axi_burst take_address(bit is_write, logic [IdW-1:0] id,
                                                   logic [AddrW-1:0] address, logic [7:0] len,
                                                   logic [2:0] size, logic [1:0] burst);
    lug_tb_axi_burst item = new();
    string channel = is_write ? "aw" : "ar";
    if ($isunknown({id, address, len, size, burst}))
      log.error($sformatf("%s payload unknown at handshake", channel));
    item.is_write = is_write;
    item.id = int'(id);
    item.address = 64'(address);
    item.len = int'(len);
    item.size = int'(size);
    item.burst = burst;
    item.accepted = cycle;
    item.serial = serial++;
    if (burst != BurstIncr)
      log.error($sformatf("%s burst type %0d at %h is not INCR", channel, burst, item.address));
    if (item.size > MaxSize)
      log.error($sformatf("%s size %0d wider than the %0d-bit bus", channel, item.size, DataW));
    if (item.crosses_page())
      log.error($sformatf(
                "%s burst at %h len %0d size %0d crosses a 4 KB boundary",
                channel,
                item.address,
                item.len,
                item.size
                ));
    foreach (error_rules[index]) begin
      if (error_rules[index].is_write == is_write && error_rules[index].hit(item.address)) begin
        item.resp = error_rules[index].resp;
        errors_injected++;
      end
    end
    return item;
  endfunction

  // byte lanes that a beat may strobe
  function automatic void beat_lanes(lug_tb_axi_burst item, output int first, output int last);
    longint unsigned address = item.beat_address(item.beat);
    longint unsigned aligned = (address >> item.size) << item.size;
    first = int'(address % StrbW);
    last  = int'((aligned + (64'd1 << item.size) - 1) % StrbW);
  endfunction

  function automatic void take_write_beat();
    lug_tb_axi_burst item = write_bursts[0];
    write_beat_t beat = write_beats.pop_front();
    longint unsigned base = (item.beat_address(item.beat) / StrbW) * StrbW;
    int first;
    int last;

    beat_lanes(item, first, last);
    for (int lane = 0; lane < StrbW; lane++) begin
      if (beat.strb[lane] !== 1'b1) continue;
      if (lane < first || lane > last) begin
        log.error($sformatf(
                  "wstrb lane %0d outside the transfer at %h", lane, item.beat_address(item.beat)));
      end else if (item.resp == RespOkay) begin
        store.write_byte(base + lane, beat.data[8*lane+:8]);
      end
    end
    if ($isunknown(beat.strb)) log.error("wstrb unknown");
    if (item.beat == item.len && beat.last !== 1'b1)
      log.error($sformatf("wlast missing on beat %0d of the burst at %h", item.len, item.address));
    if (item.beat < item.len && beat.last === 1'b1)
      log.error($sformatf(
                "wlast on beat %0d of a %0d-beat burst at %h", item.beat, item.len + 1, item.address
                ));
    write_beat_count++;
    item.beat++;
    if (item.beat > item.len) begin
      void'(write_bursts.pop_front());
      item.due = cycle + cfg.write_latency + rng.below(cfg.write_jitter + 1);
      write_responses.push_back(item);
      write_count++;
    end
  endfunction

  // oldest due entry of each ID, so responses of one ID stay in order
  function automatic int pick(ref lug_tb_axi_burst queue[$]);
    int candidates[$];
    bit seen[int];
    foreach (queue[index]) begin
      if (seen.exists(queue[index].id)) continue;
      seen[queue[index].id] = 1;
      if (queue[index].due <= cycle) candidates.push_back(index);
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.below(candidates.size())];
  endfunction

  function automatic int index_of(ref lug_tb_axi_burst queue[$], lug_tb_axi_burst item);
    foreach (queue[index]) if (queue[index] == item) return index;
    return -1;
  endfunction

  function automatic bit older_other_id(ref lug_tb_axi_burst queue[$], int chosen);
    for (int index = 0; index < chosen; index++) if (queue[index].id != queue[chosen].id) return 1;
    return 0;
  endfunction

  function automatic logic [DataW-1:0] read_beat_data(lug_tb_axi_burst item);
    logic [DataW-1:0] data = '0;
    longint unsigned base = (item.beat_address(item.beat) / StrbW) * StrbW;
    int first;
    int last;
    beat_lanes(item, first, last);
    for (int lane = first; lane <= last; lane++) data[8*lane+:8] = store.read_byte(base + lane);
    return data;
  endfunction

  function automatic void flush();
    write_bursts.delete();
    write_beats.delete();
    write_responses.delete();
    reads.delete();
    b_current = null;
    r_current = null;
  endfunction

  always @(posedge clk_i) begin
    bit r_go;
    cycle <= cycle + 1;
    if (!rst_ni) begin
      if (check_reset_quiet &&
          (s_axi_awvalid_i !== 1'b0 || s_axi_wvalid_i !== 1'b0 || s_axi_arvalid_i !== 1'b0))
        log.error("awvalid, wvalid or arvalid not low in reset");
      flush();
      s_axi_awready_o <= 1'b0;
      s_axi_wready_o  <= 1'b0;
      s_axi_arready_o <= 1'b0;
      s_axi_bvalid_o  <= 1'b0;
      s_axi_rvalid_o  <= 1'b0;
    end else begin
      if ($isunknown({s_axi_awvalid_i, s_axi_wvalid_i, s_axi_arvalid_i}))
        log.error("awvalid, wvalid or arvalid unknown");

      // write address and data
      if (s_axi_awvalid_i === 1'b1 && s_axi_awready_o)
        write_bursts.push_back(
            take_address(
            1'b1, s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i));
      if (s_axi_wvalid_i === 1'b1 && s_axi_wready_o) begin
        write_beat_t beat;
        beat.data = s_axi_wdata_i;
        beat.strb = s_axi_wstrb_i;
        beat.last = s_axi_wlast_i;
        write_beats.push_back(beat);
      end
      while (write_bursts.size() > 0 && write_beats.size() > 0) take_write_beat();

      // write response
      if (s_axi_bvalid_o && s_axi_bready_i === 1'b1) begin
        automatic int done = index_of(write_responses, b_current);
        write_responses.delete(done);
        b_current = null;
      end
      if (b_current == null && rng.chance(cfg.b_valid_ppm)) begin
        automatic int chosen = pick(write_responses);
        if (chosen >= 0) begin
          b_current = write_responses[chosen];
          if (older_other_id(write_responses, chosen)) writes_out_of_order++;
        end
      end

      // read address
      if (s_axi_arvalid_i === 1'b1 && s_axi_arready_o) begin
        automatic
        lug_tb_axi_burst
        item = take_address(
            1'b0, s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i
        );
        item.due = cycle + cfg.read_latency + rng.below(cfg.read_jitter + 1);
        reads.push_back(item);
        read_count++;
      end

      // read data
      if (s_axi_rvalid_o && s_axi_rready_i === 1'b1) begin
        read_beat_count++;
        r_current.beat++;
        if (r_current.beat > r_current.len) begin
          automatic int done = index_of(reads, r_current);
          reads.delete(done);
          r_current = null;
        end else if (cfg.interleave) begin
          r_current = null;
        end
      end
      r_go = rng.chance(cfg.r_valid_ppm);
      if (r_go && r_current == null) begin
        automatic int chosen = pick(reads);
        if (chosen >= 0) begin
          r_current = reads[chosen];
          if (r_current.beat == 0 && older_other_id(reads, chosen)) reads_out_of_order++;
        end
      end

      if (reads.size() > max_reads_outstanding) max_reads_outstanding = reads.size();
      if (writes_outstanding() > max_writes_outstanding)
        max_writes_outstanding = writes_outstanding();

      // outputs for the next cycle
      s_axi_awready_o <= rng.chance(
          cfg.aw_ready_ppm
      ) && (cfg.max_writes == 0 || writes_outstanding() < cfg.max_writes);
      s_axi_wready_o <= rng.chance(cfg.w_ready_ppm) && write_beats.size() < cfg.write_data_ahead;
      s_axi_arready_o <= rng.chance(
          cfg.ar_ready_ppm
      ) && (cfg.max_reads == 0 || reads.size() < cfg.max_reads);

      if (s_axi_bvalid_o && s_axi_bready_i !== 1'b1) begin
        s_axi_bvalid_o <= 1'b1;
      end else if (b_current != null) begin
        s_axi_bvalid_o <= 1'b1;
        s_axi_bid_o <= IdW'(b_current.id);
        s_axi_bresp_o <= b_current.resp;
      end else begin
        s_axi_bvalid_o <= 1'b0;
      end

      if (s_axi_rvalid_o && s_axi_rready_i !== 1'b1) begin
        s_axi_rvalid_o <= 1'b1;
      end else if (r_go && r_current != null) begin
        s_axi_rvalid_o <= 1'b1;
        s_axi_rid_o <= IdW'(r_current.id);
        s_axi_rdata_o <= read_beat_data(r_current);
        s_axi_rresp_o <= r_current.resp;
        s_axi_rlast_o <= r_current.beat == r_current.len;
      end else begin
        s_axi_rvalid_o <= 1'b0;
      end
    end
  end

  initial begin
    s_axi_awready_o = 1'b0;
    s_axi_wready_o = 1'b0;
    s_axi_arready_o = 1'b0;
    s_axi_bvalid_o = 1'b0;
    s_axi_bid_o = '0;
    s_axi_bresp_o = '0;
    s_axi_rvalid_o = 1'b0;
    s_axi_rid_o = '0;
    s_axi_rdata_o = '0;
    s_axi_rresp_o = '0;
    s_axi_rlast_o = 1'b0;
  end

  // handshake rules of the master
  property held_until_ready(logic valid, logic ready);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid;
  endproperty

  aw_held :
  assert property (held_until_ready(s_axi_awvalid_i, s_axi_awready_o))
  else log.error("awvalid dropped before awready");
  w_held :
  assert property (held_until_ready(s_axi_wvalid_i, s_axi_wready_o))
  else log.error("wvalid dropped before wready");
  ar_held :
  assert property (held_until_ready(s_axi_arvalid_i, s_axi_arready_o))
  else log.error("arvalid dropped before arready");

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_awvalid_i && !s_axi_awready_o |=> $stable(
      {
        s_axi_awid_i,
        s_axi_awaddr_i,
        s_axi_awlen_i,
        s_axi_awsize_i,
        s_axi_awburst_i,
        s_axi_awcache_i,
        s_axi_awprot_i
      }
  ))
  else log.error("aw payload changed while stalled");
  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_wvalid_i && !s_axi_wready_o |=> $stable(
      {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i}
  ))
  else log.error("w payload changed while stalled");
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_arvalid_i && !s_axi_arready_o |=> $stable(
      {
        s_axi_arid_i,
        s_axi_araddr_i,
        s_axi_arlen_i,
        s_axi_arsize_i,
        s_axi_arburst_i,
        s_axi_arcache_i,
        s_axi_arprot_i
      }
  ))
  else log.error("ar payload changed while stalled");

endmodule
