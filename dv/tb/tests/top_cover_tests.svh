// top-level tests of credit exhaustion, framer table access under load and
// the large build's planes

task automatic run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "credits_zero": test_credits_zero(plusarg_int("blocks", 0) != 0);
    "framer_table_load": test_framer_table_load();
    default: found = 0;
  endcase
endtask

task automatic read_sched_credits(int side, output int ift_free, output int line_free,
                                  output int block_free);
  bit [511:0] row;
  sw[side].table_read(UnitSched, TableStats, 32'h10001, row);
  ift_free = int'(row[15:0]);
  line_free = int'(row[31:16]);
  block_free = int'(row[47:32]);
endtask

// SACKs from b are held in the fabric for 40,000 cycles, so a keeps every
// entry or block it takes. With blocks clear, four QPs each open a window of
// 1,024 PSNs, four times the small build's in-flight entries. With blocks
// set, 72 QPs start at PSN 63, so each of their two-packet Writes needs two
// block credits, and 64 of them take every block. The scheduler must read
// zero free credits of the kind, exactly that many data packets must have
// left, and none may leave while the count stays at zero. Every Write then
// completes once the SACKs arrive.
task automatic test_credits_zero(bit blocks);
  lug_tb_path_cfg late = new();
  int qps = blocks ? int'(lug_cfg_pkg::NumBlocks) / 2 + 8 : 4;
  int target = blocks ? int'(lug_cfg_pkg::NumBlocks) : int'(lug_cfg_pkg::IftEntries);
  int ift_free;
  int line_free;
  int block_free;
  int kind_free;
  longint sent_at_zero;
  longint zero_at = -1;
  longint start_cycle;
  define_profile(0, Planes, 0, Planes);
  quick_setup();
  start();
  late.delay = 40_000;
  for (int plane = 0; plane < Planes; plane++)
    u_top.u_fabric.model.set_path(DirBToA, plane, AnyEntropy, late);

  // an ACK timeout past the SACK delay, so no probe or retransmit interferes
  for (int qp = 0; qp < qps; qp++)
    setup_pair(qp, 2'd0, 0, .ack_timeout(2048), .init_window_kb(4096),
               .start_psn_ab(blocks ? 63 : 0));
  read_sched_credits(0, ift_free, line_free, block_free);
  $display("credits free at rest: in-flight %0d, lines %0d, blocks %0d", ift_free, line_free,
           block_free);
  if (ift_free != int'(lug_cfg_pkg::IftEntries) || block_free != int'(lug_cfg_pkg::NumBlocks))
    fail("credits not full at rest");
  for (int qp = 0; qp < qps; qp++) begin
    if (blocks) void'(post(0, qp, 2048, 0));
    else for (int index = 0; index < 5; index++) void'(post(0, qp, 256 * 1024, 0));
    sw[0].ring_sq(qp);
  end

  start_cycle = u_top.cycle;
  while (zero_at < 0 && u_top.cycle - start_cycle < 30_000) begin
    read_sched_credits(0, ift_free, line_free, block_free);
    kind_free = blocks ? block_free : ift_free;
    if (kind_free == 0) zero_at = u_top.cycle;
  end
  if (zero_at < 0) begin
    fail($sformatf("%s credits never reached zero (%0d free, %0d data packets sent)",
                   blocks ? "block" : "in-flight", kind_free, sb.counts.data_sent));
  end else begin
    // frames committed before the read still wait for their payload reads
    u_top.wait_cycles(3000);
    sent_at_zero = sb.counts.data_sent;
    $display("%s credits at zero at cycle %0d with %0d data packets sent",
             blocks ? "block" : "in-flight", zero_at, sent_at_zero);
    if (sent_at_zero != longint'(target))
      fail($sformatf("%0d data packets sent with the credits used up, expected %0d",
                     sent_at_zero, target));
    u_top.wait_cycles(5000);
    read_sched_credits(0, ift_free, line_free, block_free);
    kind_free = blocks ? block_free : ift_free;
    if (kind_free != 0) fail($sformatf("%0d credits free with no SACK delivered", kind_free));
    if (sb.counts.data_sent != sent_at_zero)
      fail($sformatf("%0d data packets left while no credit was free",
                     sb.counts.data_sent - sent_at_zero));
    if (u_top.cycle - start_cycle > 40_000) fail("the check outlasted the SACK delay");
  end

  wait_done(600_000);
  u_top.wait_cycles(2000);
  read_sched_credits(0, ift_free, line_free, block_free);
  if (ift_free != int'(lug_cfg_pkg::IftEntries))
    fail($sformatf("%0d in-flight credits free after completion", ift_free));
  finish();
endtask

// Both directions run full Writes on eight QPs while software reads and
// rewrites the framer's peer address rows, so every access competes with
// data and control frames for a lookup slot. Every read must return the row
// last written, and the frames around the accesses must keep their addresses,
// which the scoreboard and the receiving instance check.
task automatic test_framer_table_load();
  int accesses = int'(plusarg_int("accesses", 24));
  int mismatches = 0;
  longint sent_before;
  define_profile(0, 16, 0, Planes);
  quick_setup();
  start();
  for (int qp = 0; qp < 8; qp++) setup_pair(qp, 2'd0, 0);
  keep_busy(8, 1, 16 * 1024, 0, 6);
  keep_busy(8, 0, 16 * 1024, 4000, 6);
  sent_before = sb.counts.data_sent;

  for (int access = 0; access < accesses; access++) begin
    int side = access % Sides;
    int plane = (access / Sides) % Planes;
    bit [511:0] row;
    if (access % 3 == 2)
      sw[side].write_peer_addr(0, plane, local_mac(1 - side, plane), local_gid(1 - side));
    sw[side].table_read(UnitFramer, TablePeerAddr, plane, row);
    if (row[47:0] != local_mac(1 - side, plane) || row[175:48] != local_gid(1 - side)) begin
      mismatches++;
      fail($sformatf("side %0d peer address row %0d read %012h %032h", side, plane, row[47:0],
                     row[175:48]));
    end
  end
  if (sb.counts.data_sent - sent_before < 200)
    fail($sformatf("only %0d data packets sent during the accesses",
                   sb.counts.data_sent - sent_before));
  $display("%0d framer table accesses under load, %0d data packets sent meanwhile", accesses,
           sb.counts.data_sent - sent_before);
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask
