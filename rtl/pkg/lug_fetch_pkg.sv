package lug_fetch_pkg;

  import lug_cfg_pkg::*;

  // host reads never cross a 4 KB page
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageByteW = $clog2(PageBytes);
  localparam int unsigned PageNumW = AxiAddrW - PageByteW;
  localparam int unsigned PageLines = PageBytes / DpBytes;
  localparam int unsigned PageLineW = $clog2(PageLines);
  localparam int unsigned BurstW = $clog2(PageLines + 1);

  // payload buffer banks, interleaved on line bit 0
  localparam int unsigned PbufBanks = 2;
  localparam int unsigned BankLines = PbufLines / PbufBanks;
  localparam int unsigned BankAddrW = LineW - 1;
  localparam int unsigned WriteQueueDepth = 2;

  localparam int unsigned ErrQueueDepth = 4;

  // AXI read attributes
  localparam logic [2:0] ArSize = 3'($clog2(DpBytes));
  localparam logic [1:0] ArBurstIncr = 2'b01;
  localparam logic [3:0] ArCache = 4'b0011;
  localparam logic [2:0] ArProt = 3'b000;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic [LineW-1:0] line;
    logic [QpW-1:0]   qp;
  } tag_alloc_t;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [DpW-1:0]     data;
    logic [1:0]         resp;
    logic               last;
  } read_beat_t;

  typedef struct packed {
    logic [BankAddrW-1:0] addr;
    logic [DpW-1:0]       data;
  } bank_write_t;

  // statistics row 0, 64-bit fields from bit 0 up
  typedef struct packed {
    logic [63:0] read_errors;
    logic [63:0] beats;
    logic [63:0] bursts;
    logic [63:0] commands;
  } fetch_stats_t;

endpackage
