#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the test lines, measured with Verilator."""

import argparse
import collections
import heapq
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

FAILURE_TEXT = re.compile(r"^(ERROR|FATAL):|^%(Error|Fatal)|assertion .*failed|TEST FAILED|"
                          r"Segmentation fault|core dumped", re.IGNORECASE)
VERILATE = ["--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user", "-Wno-fatal"]
MODELS = "rtl/macros/"
PLAN_TESTBENCH = "dv/tb/lug_tb_cover.sv"
Test = collections.namedtuple("Test", "name filelist top seed plusargs random_init")


def parse_lists(paths, select, skip):
    tests, known, skipped, problems = [], [], [], []
    for path in paths:
        for number, line in enumerate(open(path, encoding="utf-8"), 1):
            words = line.split("#", 1)[0].split()
            if words[:1] == ["known_issue"]:
                known.append(next((word for word in words[1:] if "=" not in word), line.strip()))
                continue
            random_init = bool(words) and words[0].startswith("random_init=")
            words = words[random_init:]
            if not words:
                continue
            if (len(words) < 4 or not words[3].isdigit() or not os.path.isfile(words[1])
                    or any(not word.startswith("+") for word in words[4:])):
                problems.append(f"{path}:{number}: unparsed test line")
            elif words[0] in (test.name for test in tests):
                problems.append(f"{path}:{number}: a second test named {words[0]}")
            elif not re.search(select, words[0]) or skip and re.search(skip, words[0]):
                skipped.append(words[0])
            else:
                tests.append(Test(*words[:4], words[4:], random_init))
    return tests, known, skipped, problems


def list_files(filelist, lists=None):
    lists = set() if lists is None else lists
    lists.add(os.path.normpath(filelist))
    words = " ".join(line.split("//", 1)[0] for line in open(filelist, encoding="utf-8")).split()
    sources = []
    for index, word in enumerate(words):
        if index and words[index - 1] in ("-f", "-F"):
            sources += list_files(word, lists)[0]
        elif not word.startswith(("-", "+")):
            sources.append(os.path.normpath(word))
    return sources, lists


def call(command, log_path, timeout, append=False):
    with open(log_path, "a" if append else "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        begin, expired = time.monotonic(), []
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)

        # wait4 adds the compilers that make waited for to the processor time
        timer = threading.Timer(timeout, lambda: expired.append(os.killpg(process.pid, signal.SIGKILL)))
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = code = os.waitstatus_to_exitcode(status)
    seconds, processor = time.monotonic() - begin, usage.ru_utime + usage.ru_stime
    if expired:
        return f"timed out after {timeout} s ({log_path})", seconds, processor
    return (f"exit code {code} ({log_path})" if code else None), seconds, processor


def verilate(group, folder, args):
    filelist, top, random_init = group
    command = [args.verilator, *VERILATE, "-f", filelist, "--top-module", top, "--Mdir", folder, "-o", "sim"]
    return call(command + ["--x-initial", "unique"] * random_init, folder + ".log", args.timeout)


def compile_model(group, folder, jobs, args):
    options = [f"{name}={args.optimize}" for name in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL")]
    command = ["make", "-C", folder, "-f", f"V{group[1]}.mk", "-j", str(jobs), *options, "sim"]
    return call(command, folder + ".log", args.timeout, append=True)


def run(test, binary, args):
    data = os.path.join(args.out, "data", test.name + ".dat")
    log_path = os.path.join(args.out, "runs", test.name + ".log")
    plusargs = [f"+build_dir={args.out}/runs/{test.name}" if arg.startswith("+build_dir=") else arg
                for arg in test.plusargs]

    # the whole model starts from random values, not only the module the line names
    reason, seconds, processor = call([binary, f"+verilator+seed+{test.seed}",
                                       *["+verilator+rand+reset+2"] * test.random_init,
                                       f"+verilator+coverage+file+{data}", *plusargs], log_path, args.timeout)
    lines = open(log_path, encoding="utf-8", errors="replace").read().splitlines()[1:]
    failures = [line.strip() for line in lines if FAILURE_TEXT.search(line)]
    if not reason and failures:
        reason = f"log reports {failures[0]} ({log_path})"
    if not reason and "TEST PASSED" not in (line.strip() for line in lines):
        reason = f"no TEST PASSED line ({log_path})"
    if not reason and not os.path.isfile(data):
        reason = f"no coverage data written ({log_path})"
    return reason, seconds, processor


def read_data(path, keep, failures, marker=""):
    counts, spans = collections.Counter(), collections.defaultdict(set)
    for number, text in enumerate(open(path, encoding="utf-8", errors="replace"), 1):
        if marker not in text:
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text.rstrip("\n"))
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item) if match else {}
        if not set("flnto") <= set(fields):
            if match or not text.startswith("#"):
                failures.append(f"{path}:{number}: unparsed line")
            continue

        # instances and parameter sets of one source point add up
        key = (os.path.relpath(fields["f"]), int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
        if keep(key):
            counts[key] += int(match[2])
            spans[key].update(fields.get("S", fields["l"]).split(","))

    # a case arm is a branch, and a line counts as run when every block that holds it ran
    branches = {key: count for key, count in counts.items() if key[3] == "branch" or key[3:] == ("line", "case")}
    lines = {}
    for key in (key for key in counts if key[3] == "line"):
        for span in spans[key]:
            first, _, last = span.partition("-")
            for line in range(int(first), int(last or first) + 1):
                lines[(key[0], line)] = min(counts[key], lines.get((key[0], line), counts[key]))
    return lines, branches, {key: count for key, count in counts.items() if key[3] == "user"}


def read_exclusions(path, failures):
    exclusions = []
    for number, text in enumerate(open(path, encoding="utf-8"), 1):
        words, origin = text.split("#", 1)[0].split(None, 2), f"{path}:{number}"
        if not words:
            continue
        if len(words) < 3 or not os.path.isfile(words[0]):
            failures.append(f"{origin}: expected an RTL file, a region and a reason")
            continue
        source, (region, _, anchor) = os.path.normpath(words[0]), words[1].partition("~")
        source_lines = open(source, encoding="utf-8").read().splitlines()
        if region.startswith("function:"):
            name = re.escape(region.split(":", 1)[1])
            starts = [index for index, line in enumerate(source_lines, 1)
                      if re.match(rf"\s*function\b.*\b{name}\s*\(", line)]
            ends = [index for index, line in enumerate(source_lines, 1)
                    if re.match(r"\s*endfunction\b", line) and index > (starts or [len(source_lines)])[0]]
            bounds = (starts[0], ends[0]) if starts and ends else None
        else:
            bounds = re.fullmatch(r"(\d+)(?:-(\d+))?", region)
            bounds = bounds and (int(bounds[1]), int(bounds[2] or bounds[1]))
        if not bounds:
            failures.append(f"{origin}: no line, range or function {region} in {source}")

        # designers move code between files, so an anchored line must still hold its text
        elif anchor and anchor not in (source_lines[bounds[0] - 1:bounds[0]] or [""])[0]:
            failures.append(f"{origin}: line {bounds[0]} of {source} no longer holds {anchor}")
        else:
            exclusions.append((origin, source, *bounds))
    return exclusions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per build or run")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--optimize", default="-O0", help="C++ optimization of the models")
    parser.add_argument("--build-jobs", type=int, default=0, help="most compile jobs of one model")
    parser.add_argument("--select", default="", help="regular expression of the test names run")
    parser.add_argument("--skip", default="", help="regular expression of test names left out")
    parser.add_argument("--rtl-list", action="append", default=[], help="build file list whose RTL is scored")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--plan-points", default="dv/coverage/plan_points.txt")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("lists", nargs="+", help="tests.txt files")
    args = parser.parse_args()
    start = time.monotonic()
    for folder in ("build", "runs", "data"):
        shutil.rmtree(os.path.join(args.out, folder), ignore_errors=True)
        os.makedirs(os.path.join(args.out, folder))

    # tests and scored files
    tests, known, skipped, failures = parse_lists(args.lists, args.select, args.skip)
    groups = collections.defaultdict(list)
    for test in tests:
        groups[(test.filelist, test.top, test.random_init)].append(test)
    rtl = set()
    for build_list in args.rtl_list:
        rtl |= {source for source in list_files(build_list)[0]
                if source.startswith("rtl/") and not source.startswith(MODELS)}
        if not any(os.path.normpath(build_list) in list_files(group[0])[1] for group in groups):
            failures.append(f"no test that runs elaborates {build_list}")
    if not tests or not rtl:
        failures.append("no test line or no RTL file")

    # one model per file list, top and initial state, largest first; builds go ahead of runs
    order = sorted(groups, key=lambda group: -sum(map(os.path.getsize, list_files(group[0])[0])))
    folders = [os.path.join(args.out, "build", f"{index:02d}_{group[1]}") for index, group in enumerate(order)]
    queue = [(1, index, "verilate", group, folder) for index, (group, folder) in enumerate(zip(order, folders))]
    heapq.heapify(queue)
    results, times, free, uncompiled, condition = {}, [], [args.jobs], [len(order)], threading.Condition()

    # a model's objects go once it is linked, and its binary once its last run ends, which
    # keeps only the models that still have runs to do on the disk
    left = {folder: len(groups[group]) for group, folder in zip(order, folders)}

    def prune(folder, keep):
        for name in os.listdir(folder) if os.path.isdir(folder) else []:
            if name not in keep:
                path = os.path.join(folder, name)
                shutil.rmtree(path) if os.path.isdir(path) and not os.path.islink(path) else os.remove(path)

    # the compiles share the jobs, so no large model is left to one job
    def need(kind):
        return min(args.build_jobs or args.jobs, -(-args.jobs // uncompiled[0])) if kind == "compile" else 1

    def work():
        while True:
            with condition:
                while free[0] < (need(queue[0][2]) if queue else args.jobs):
                    condition.wait()
                if not queue:
                    return
                rank, index, kind, item, folder = heapq.heappop(queue)
                slots = need(kind)
                free[0] -= slots
            try:
                if kind == "verilate":
                    reason, seconds, processor = verilate(item, folder, args)
                elif kind == "compile":
                    reason, seconds, processor = compile_model(item, folder, slots, args)
                else:
                    reason, seconds, processor = run(item, folder + "/sim", args)
            except OSError as error:
                reason, seconds, processor = str(error), 0.0, 0.0
            name = item.name if kind == "run" else folder
            with condition:
                print(f"{'FAIL' if reason else 'done'} {kind} {name} {seconds:.0f} s"
                      f"{': ' + reason if reason else ''}", flush=True)
                times.append((kind, name, seconds, processor, slots))
                uncompiled[0] -= kind == "compile" or kind == "verilate" and bool(reason)
                if kind == "verilate" and not reason:
                    heapq.heappush(queue, (0, index, "compile", item, folder))
                elif kind == "compile" and not reason:
                    prune(folder, keep=("sim",))
                    for test in groups[item]:
                        heapq.heappush(queue, (2, index, "run", test, folder))
                elif kind == "run":
                    results[item.name] = reason
                    left[folder] -= 1
                    if not left[folder]:
                        prune(folder, keep=())
                else:
                    prune(folder, keep=())
                    results.update((test.name, "not built") for test in groups[item])
                free[0] += slots
                condition.notify_all()

    threads = [threading.Thread(target=work) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    with open(os.path.join(args.out, "times.txt"), "w", encoding="utf-8") as handle:
        handle.write("step       wall s  processor s  jobs  model or test\n")
        handle.write("".join(f"{kind:<8} {seconds:>8.0f} {processor:>12.0f} {slots:>5}  {name}\n"
                             for kind, name, seconds, processor, slots in sorted(times, key=lambda row: -row[3])))
    failures += [f"test {name}: {reason}" for name, reason in sorted(results.items()) if reason]

    # merge the runs that passed, and note which runs reach each plan point
    passed = sorted(name for name, reason in results.items() if not reason)
    merged = os.path.join(args.out, "merged.dat")
    data = [os.path.join(args.out, "data", name + ".dat") for name in passed]
    lines, branches, points, reached = {}, {}, {}, collections.defaultdict(list)
    if not data or call([args.verilator + "_coverage", "--write", merged, *data],
                        os.path.join(args.out, "merge.log"), args.timeout)[0]:
        failures.append(f"no coverage data, or verilator_coverage failed ({args.out}/merge.log)")
    else:
        lines, branches, points = read_data(merged, lambda key: key[0] in rtl or key[3] == "user", failures)
        for name, path in zip(passed, data):
            for key, count in read_data(path, lambda key: True, failures, "\x01t\x02user\x01")[2].items():
                reached[key] += [name] * bool(count)

    exclusions = read_exclusions(args.exclusions, failures)
    for origin, source, first, last in exclusions:
        matched = [key for key in [*lines, *branches] if key[0] == source and first <= key[1] <= last]
        if not matched:
            failures.append(f"{origin}: the exclusion matches no line or branch")
        for key in matched:
            count = lines.pop(key) if len(key) == 2 else branches.pop(key)
            if count:
                failures.append(f"{origin}: excluded {source}:{key[1]} was reached {count} times")

    # table by unit
    rows = collections.defaultdict(lambda: [0, 0, 0, 0])
    for table, column in ((lines, 0), (branches, 2)):
        for key, count in table.items():
            for unit in (key[0].split("/")[1], "total"):
                rows[unit][column] += bool(count)
                rows[unit][column + 1] += 1
    report = [f"{'unit':<10} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"]
    for unit in sorted(rows, key=lambda unit: (unit == "total", unit)):
        hits = [f"{row[0]:>6}/{row[1]:<6} {100.0 * row[0] / max(row[1], 1):>6.1f}"
                for row in (rows[unit][:2], rows[unit][2:])]
        report.append(f"{unit:<10} {hits[0]} {hits[1]}")
    for name, hit, total in (("line", *rows["total"][:2]), ("branch", *rows["total"][2:])):
        if not total or 100.0 * hit < args.target * total:
            failures.append(f"{name} coverage {100.0 * hit / max(total, 1):.1f}% is below {args.target:g}%")

    # cover points of the test plan: the top-level testbench's and the named design points
    design = set(filter(None, (line.split("#")[0].strip() for line in open(args.plan_points, encoding="utf-8"))))
    plan = {key: count for key, count in points.items()
            if key[0] == PLAN_TESTBENCH or (key[0] in rtl and key[4] in design)}
    written = open(PLAN_TESTBENCH, encoding="utf-8").read().count("cover property") + len(design)
    if len(plan) != written:
        absent = " ".join(sorted(design - {key[4] for key in plan}))
        failures.append(f"{len(plan)} plan cover points collected of the {written} in "
                        f"{PLAN_TESTBENCH} and {args.plan_points} (absent: {absent or 'none named'})")
    failures += [f"plan cover point {key[4]} missed" for key, count in sorted(plan.items()) if not count]

    uncovered = [f"{key[0]}:{key[1]}: line" for key, count in sorted(lines.items()) if not count]
    uncovered += [f"{key[0]}:{key[1]}: {key[4]} branch, column {key[2]}"
                  for key, count in sorted(branches.items()) if not count]
    uncovered += [f"{key[0]}:{key[1]}: cover point {key[4]}" for key, count in sorted(points.items()) if not count]
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("".join(line + "\n" for line in uncovered))
    with open(os.path.join(args.out, "plan_points.txt"), "w", encoding="utf-8") as handle:
        handle.write("".join(f"{key[4]}: {' '.join(reached[key]) or 'none'}\n" for key in sorted(plan)))

    usage = os.times()
    silent = sorted(source for source in rtl if not any(key[0] == source for key in lines))
    report += [
        "",
        f"plan cover points hit: {sum(map(bool, plan.values()))} of {len(plan)}",
        f"runs passed: {len(passed)} of {len(results)}; known issues not run: {len(known)}; "
        f"left out by --select '{args.select}' and --skip '{args.skip}': {len(skipped)} (named in summary.txt)",
        f"exclusions: {len(exclusions)}; RTL files without a line point: {' '.join(silent) or 'none'}",
        f"uncovered lines, branches and points: {args.out}/uncovered.txt, plan points by run: "
        f"{args.out}/plan_points.txt",
        f"{(time.monotonic() - start) / 60.0:.1f} minutes on {args.jobs} jobs, "
        f"{(usage.children_user + usage.children_system) / 60.0:.1f} processor minutes",
        *[f"FAIL {failure}" for failure in failures],
    ]
    print("\n".join(report))
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report + ["", "runs counted: " + " ".join(passed),
                                          "lines left out: " + " ".join(skipped)]) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
