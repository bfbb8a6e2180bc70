// throughput account of both instances, from the counters of lug_tb_perf

`ifndef LUG_TB_NETLIST
function automatic void perf_snapshot();
  u_top.u_dut_a.u_perf.snapshot();
  u_top.u_dut_b.u_perf.snapshot();
endfunction

// each instance's account is that of the direction it transmits
function automatic void perf_report();
  u_top.u_dut_a.u_perf.report("a>b");
  u_top.u_dut_b.u_perf.report("b>a");
endfunction
`else
// a netlist has no probes for the account, so a test that asks for it fails
function automatic void perf_snapshot();
  $error("the throughput account needs the RTL hierarchy");
endfunction

function automatic void perf_report();
  $error("the throughput account needs the RTL hierarchy");
endfunction
`endif
