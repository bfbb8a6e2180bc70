package lug_tb_axi_pkg;

  import lug_tb_pkg::*;

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespExokay = 2'b01;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;
  localparam bit [1:0] BurstFixed = 2'b00;
  localparam bit [1:0] BurstIncr = 2'b01;
  localparam bit [1:0] BurstWrap = 2'b10;
  localparam int PageBytes = 4096;

  class lug_tb_mem_page;
    byte unsigned data[PageBytes];
    bit written[PageBytes];
  endclass

  // sparse byte memory, 4 KB pages created on first write
  class lug_tb_mem_store;
    byte unsigned fill = 8'h00;
    longint unwritten_reads = 0;
    local lug_tb_mem_page pages[longint unsigned];

    function lug_tb_mem_page page(longint unsigned address, bit create);
      longint unsigned number = address / PageBytes;
      if (!pages.exists(number)) begin
        lug_tb_mem_page fresh;
        if (!create) return null;
        fresh = new();
        foreach (fresh.data[index]) fresh.data[index] = fill;
        pages[number] = fresh;
      end
      return pages[number];
    endfunction

    function void write_byte(longint unsigned address, byte unsigned value);
      lug_tb_mem_page target = page(address, 1);
      target.data[address%PageBytes] = value;
      target.written[address%PageBytes] = 1;
    endfunction

    function byte unsigned read_byte(longint unsigned address);
      lug_tb_mem_page source = page(address, 0);
      if (source == null || !source.written[address%PageBytes]) begin
        unwritten_reads++;
        return source == null ? fill : source.data[address%PageBytes];
      end
      return source.data[address%PageBytes];
    endfunction

    function bit is_written(longint unsigned address);
      lug_tb_mem_page source = page(address, 0);
      return source != null && source.written[address%PageBytes];
    endfunction

    function void write_bytes(longint unsigned address, byte unsigned values[]);
      foreach (values[index]) write_byte(address + index, values[index]);
    endfunction

    function void read_bytes(longint unsigned address, int length, ref byte unsigned values[]);
      values = new[length];
      foreach (values[index]) values[index] = read_byte(address + index);
    endfunction

    function void clear();
      pages.delete();
      unwritten_reads = 0;
    endfunction

    function int page_count();
      return pages.num();
    endfunction
  endclass

  // SLVERR (or another response) on the Nth burst starting in [low, high]
  class lug_tb_axi_error_rule;
    bit is_write;
    longint unsigned low;
    longint unsigned high;
    int nth;
    bit [1:0] resp;
    int seen = 0;
    bit fired = 0;

    function bit hit(longint unsigned address);
      if (fired || address < low || address > high) return 0;
      seen++;
      if (seen != nth) return 0;
      fired = 1;
      return 1;
    endfunction
  endclass

  class lug_tb_axi_burst;
    bit is_write;
    int id;
    longint unsigned address;
    int len;
    int size;
    bit [1:0] burst;
    bit [1:0] resp = RespOkay;
    int beat = 0;
    longint due = 0;
    longint accepted = 0;
    longint serial = 0;

    function longint unsigned beat_address(int index);
      longint unsigned aligned = (address >> size) << size;
      if (index == 0) return address;
      return aligned + (longint'(index) << size);
    endfunction

    function longint unsigned last_byte();
      longint unsigned aligned = (address >> size) << size;
      return aligned + ((longint'(len) + 1) << size) - 1;
    endfunction

    function bit crosses_page();
      return (address / PageBytes) != (last_byte() / PageBytes);
    endfunction
  endclass

  // channel settings, ready probabilities in parts per million
  class lug_tb_axi_mem_cfg;
    int unsigned aw_ready_ppm = 1_000_000;
    int unsigned w_ready_ppm = 1_000_000;
    int unsigned ar_ready_ppm = 1_000_000;
    int unsigned b_valid_ppm = 1_000_000;
    int unsigned r_valid_ppm = 1_000_000;
    int unsigned read_latency = 510;
    int unsigned read_jitter = 0;
    int unsigned write_latency = 20;
    int unsigned write_jitter = 0;
    int max_reads = 0;
    int max_writes = 0;
    int write_data_ahead = 256;
    bit interleave = 0;

    function void backpressure(int unsigned ready_ppm);
      aw_ready_ppm = ready_ppm;
      w_ready_ppm  = ready_ppm;
      ar_ready_ppm = ready_ppm;
      b_valid_ppm  = ready_ppm;
      r_valid_ppm  = ready_ppm;
    endfunction
  endclass

endpackage
