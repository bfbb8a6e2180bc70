#!/usr/bin/env python3
"""Apply deliberate test bugs to copies of the RTL and check that a proof fails.

Each bug is one line changed in a copy of rtl/ under the output folder; the
repository is never touched. A bug counts as caught only when its task ends in
FAIL, which the solver reports with a counterexample trace. An undecided proof
(UNKNOWN), an error or a time-out is not a catch.
"""

import argparse
import os
import re
import shutil
import sys

import run

# file, text, replacement, sby file, task
BUGS = [
    ("rtl/common/lug_fifo.sv", "push_ready_q <= count_d != Full;",
     "push_ready_q <= count_q != Full;", "fifo", "depth4"),
    ("rtl/common/lug_fifo.sv", "read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;",
     "read_ptr_q <= (read_ptr_q == LastPtr) ? PtrW'(1) : read_ptr_q + 1'b1;", "fifo", "depth3"),
    ("rtl/common/lug_fifo_ram.sv",
     "assign push_ahead = push && ram_count_q == '0 && !in_flight_q && ahead_room;",
     "assign push_ahead = push && ram_count_q == '0 && ahead_room;", "fifo_ram", "depth4"),
    ("rtl/common/lug_rr_arb.sv", "assign above_d = ~(gnt_o | (gnt_o - 1'b1));",
     "assign above_d = ~gnt_o;", "rr_arb", "n4"),
    ("rtl/ctrl/lug_ctrl_qp.sv", "QpError: allowed = current == QpReady;",
     "QpError: allowed = current != QpReset;", "ctrl_qp", "proof_size"),
    ("rtl/sched/lug_sched_commit.sv", "            take_ift = 1'b1;\n", "", "sched_commit", "small"),
    ("rtl/sched/lug_sched_commit.sv", "row_next.next_psn = c_row_q.next_psn + 1'b1;",
     "row_next.next_psn = c_row_q.next_psn + 2'd2;", "sched_commit", "small"),
    ("rtl/sched/lug_sched_commit.sv", "end else if (!half_i.edge_ok) begin",
     "end else if (1'b0) begin", "sched_commit", "small"),
    ("rtl/tracker/lug_tracker_ift.sv", "if (alloc_i && !list_valid) begin",
     "if (alloc_i) begin", "tracker_alloc", "entries"),
    ("rtl/tracker/lug_tracker_pool.sv", "used_q <= used_q + 16'(alloc_i) - 16'(free_i);",
     "used_q <= used_q + 16'(alloc_i);", "tracker_alloc", "blocks"),
    ("rtl/deliver/lug_deliver_pool.sv", "if (refill && !list_valid) begin",
     "if (refill) begin", "deliver_pool", "blocks2"),
    ("rtl/deliver/lug_deliver_pool.sv",
     "assign drain_rest = drain_q.mask & ~(WinSlots'(1) << drain_idx);",
     "assign drain_rest = drain_q.mask;", "deliver_pool", "blocks2"),
    ("rtl/sched/lug_sched_tags.sv", "assign read_tag  = fwd_q ? fwd_tag_q : rdata;",
     "assign read_tag  = rdata;", "sched_tags", ""),
    ("rtl/sched/lug_sched_tags.sv",
     "valid_q <= (valid_q | set_mask) & ~(alloc_valid_i ? clear_mask : '0);",
     "valid_q <= valid_q | set_mask;", "sched_tags", ""),
    ("rtl/work/lug_work_rmw.sv", "if (!(rd_i && bank_of(rd_addr_i) == BankW'(b))) begin",
     "if (1'b1) begin", "work_rmw", "banks4"),
    ("rtl/work/lug_work_rmw.sv", "if (valid_q[wr_bank][s] && addr_q[wr_bank][s] == wr_addr_i) begin",
     "if (1'b0) begin", "work_rmw", "banks1"),
    ("rtl/sched/lug_sched_credits.sv",
     "assign pin_room[i] = (PinW + 1)'(i) >= pin_count_q || headroom >= PosW'(room_lines_i);",
     "assign pin_room[i] = 1'b1;", "sched_pin", ""),
    ("rtl/work/lug_work_cpl.sv", "if (active && psn_lt(row.placed, p1_psn_q)) begin",
     "if (active) begin", "work_cpl", ""),
    ("rtl/work/lug_work_cpl.sv", "                fill_push_data.msg = row.head;",
     "                fill_push_data.msg = row.held;", "work_cpl", ""),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal/plant")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--filter", default="", help="regular expression on sby names")
    args = parser.parse_args()

    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)
    run.write_proof_package(out_dir)
    env = run.tool_environment(out_dir)

    caught, tried = 0, 0
    for number, (path, text, replacement, name, task) in enumerate(BUGS, 1):
        if args.filter and not re.search(args.filter, name):
            continue
        tried += 1
        root = os.path.join(out_dir, f"bug{number}")
        shutil.rmtree(root, ignore_errors=True)
        shutil.copytree("rtl", os.path.join(root, "rtl"))
        shutil.copytree(run.FORMAL_DIR, os.path.join(root, run.FORMAL_DIR))
        target = os.path.join(root, path)
        with open(target, encoding="utf-8") as handle:
            source = handle.read()
        if source.count(text) != 1:
            print(f"bug {number}: line not found once in {path}")
            return 1
        with open(target, "w", encoding="utf-8") as handle:
            handle.write(source.replace(text, replacement))
        sby_file = os.path.join(run.FORMAL_DIR, f"{name}.sby")
        status = run.run_task(sby_file, task, root, args.timeout, env, cwd=root)[3]
        caught += status == "FAIL"
        print(f"bug {number}: {path} {name} {task}: {status}")
        sys.stdout.flush()
    print(f"{caught} of {tried} caught")
    return 0 if caught == tried else 1


if __name__ == "__main__":
    sys.exit(main())
