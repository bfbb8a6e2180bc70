package axi_test_pkg;

  import lug_tb_axi_pkg::*;

  class axi_test_burst;
    rand int unsigned id;
    rand int unsigned len;
    rand int unsigned size;
    rand int unsigned page;
    rand int unsigned offset;
    int unsigned id_count = 16;
    int unsigned max_size = 5;
    int unsigned pages = 16;
    longint unsigned region = 64'h0000_0040_0000_0000;

    bit is_write;
    longint unsigned address;
    int strobe_ppm = 1_000_000;
    byte unsigned data[];
    bit strobe[];
    bit [1:0] expect_resp = RespOkay;
    int beat = 0;
    longint serial;
    bit done = 0;

    constraint c_fields {
      id < id_count;
      size <= max_size;
      page < pages;
      offset < 4096;
      len dist {
        [ 0 :   3] := 40,
        [ 4 :  31] := 40,
        [32 : 255] := 20
      };
    }

    // cut at the 4 KB page, as a master must
    function void post_randomize();
      longint unsigned aligned;
      int unsigned room;
      address = region + longint'(page) * 4096 + offset;
      aligned = (address >> size) << size;
      room = int'((4096 - aligned % 4096) >> size);
      if (len + 1 > room) len = room - 1;
    endfunction

    function longint unsigned beat_address(int index);
      longint unsigned aligned = (address >> size) << size;
      if (index == 0) return address;
      return aligned + (longint'(index) << size);
    endfunction

    function void lanes(int index, int bus_bytes, output int first, output int last);
      longint unsigned at = beat_address(index);
      longint unsigned aligned = (at >> size) << size;
      first = int'(at % bus_bytes);
      last  = int'((aligned + (64'd1 << size) - 1) % bus_bytes);
    endfunction
  endclass

endpackage
