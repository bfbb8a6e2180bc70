#!/usr/bin/env python3
"""Line and branch coverage of the RTL, measured with Verilator over every test line.

Tests that share a file list and a top are built once. Every run must pass, the
data of all runs is merged with verilator_coverage, and the RTL files of the
build lists (without the macro models) are scored against the target.
"""

import argparse
import collections
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

FAILURE_TEXT = re.compile(
    r"^(ERROR|FATAL):|^%(Error|Fatal)|assertion .*failed|TEST FAILED|Segmentation fault|core dumped",
    re.IGNORECASE)

# --binary without its build step, which make runs below
VERILATE_OPTIONS = [
    "--main", "--exe", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "-Wno-fatal",
]

# gcc needs minutes to optimize a function this long (a testbench's inlined initial block)
LONG_FUNCTION = 60000

# decision arms, whichever page Verilator files them under
ARM_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
EXPRESSION_ARMS = {"cond_then", "cond_else"}

INSERT_CALL = re.compile(
    r'__vlCoverInsert\([^,]+, first, (?:true|false), "([^"]*)", (\d+), (\d+), "[^"]*", '
    r'"([^"/]*)/[^"]*", "([^"]*)", "([^"]*)"')


class Test:
    def __init__(self, origin, name, filelist, top, seed, plusargs, random_init):
        self.origin = origin
        self.random_init = random_init
        self.name = name
        self.filelist = filelist
        self.top = top
        self.seed = seed
        self.plusargs = plusargs


def parse_lists(paths):
    tests, known, problems = [], [], []
    for path in paths:
        try:
            with open(path, encoding="utf-8") as handle:
                lines = handle.read().splitlines()
        except OSError as error:
            problems.append(f"{path}: {error}")
            continue
        for number, line in enumerate(lines, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            origin = f"{path}:{number}"
            if words[0] == "known_issue":
                known.append(origin)
                continue
            random_init = None
            if words[0].startswith("random_init="):
                random_init = words.pop(0).split("=", 1)[1]
            if len(words) < 4:
                problems.append(f"{origin}: expected name, filelist, top and seed")
                continue
            name, filelist, top, seed = words[:4]
            plusargs = words[4:]
            if not seed.isdigit():
                problems.append(f"{origin}: seed {seed} is not a number")
            elif not os.path.isfile(filelist):
                problems.append(f"{origin}: no file list {filelist}")
            elif any(not arg.startswith("+") for arg in plusargs):
                problems.append(f"{origin}: only +plusargs may follow the seed")
            else:
                tests.append(Test(origin, name, filelist, top, seed, plusargs, random_init))

    seen, unique = {}, []
    for test in tests:
        if test.name in seen:
            problems.append(f"{test.origin}: name {test.name} also at {seen[test.name]}")
        else:
            seen[test.name] = test.origin
            unique.append(test)
    return unique, known, problems


def list_sources(filelist, seen=None):
    seen = set() if seen is None else seen
    sources = []
    with open(filelist, encoding="utf-8") as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if nested not in seen:
                seen.add(nested)
                sources += list_sources(nested, seen)
            index += 2
            continue
        if not word.startswith(("+", "-", "//")):
            sources.append(os.path.normpath(word))
        index += 1
    return sources


def run_logged(command, log_path, timeout, cwd=None):
    with open(log_path, "w", encoding="utf-8", errors="replace") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def log_lines(log_path):
    with open(log_path, encoding="utf-8", errors="replace") as log:
        return log.read().splitlines()[1:]


def build(group_dir, filelist, top, runtime, args):
    log_path = group_dir + ".build.log"
    if os.path.isdir(group_dir):
        shutil.rmtree(group_dir)
    start = time.monotonic()
    command = [args.verilator, *VERILATE_OPTIONS, *args.waivers, "-f", filelist,
               "--top-module", top, "--Mdir", group_dir, "-o", "sim"]
    code = run_logged(command, log_path, args.build_timeout)
    prefix = os.path.join(group_dir, "V" + top)
    if code == 0 and os.path.isfile(prefix + ".mk"):
        # every model links the same run-time objects, so one compile serves them all
        names = runtime_objects(prefix + "_classes.mk")
        runtime.fetch(names, group_dir)
        optimization = "-O0" if longest_function(group_dir) > LONG_FUNCTION else args.opt_fast
        command = ["make", "-C", group_dir, "-f", "V" + top + ".mk", f"OPT_FAST={optimization}"]
        code = run_logged(command, log_path + ".make", args.build_timeout)
        if code == 0:
            runtime.store(names, group_dir)
    seconds = time.monotonic() - start

    binary = os.path.join(group_dir, "sim")
    if code is None:
        return f"build timed out after {args.build_timeout} s ({log_path})", seconds
    if code != 0 or not os.path.isfile(binary):
        lines = log_lines(log_path)
        if os.path.isfile(log_path + ".make"):
            lines += log_lines(log_path + ".make")
        errors = [line for line in lines if line.startswith("%Error") or " error:" in line]
        first = errors[0] if errors else f"exit code {code}"
        return f"build failed: {first} ({log_path})", seconds

    # keep the binary and the generated sources, drop the bulky objects
    for pattern in ("*.o", "*.gch", "*.a"):
        for path in glob.glob(os.path.join(group_dir, pattern)):
            os.remove(path)
    return None, seconds


def longest_function(group_dir):
    longest = 0
    for path in glob.glob(os.path.join(group_dir, "*.cpp")):
        if path.endswith("__Slow.cpp"):
            continue
        start = None
        with open(path, encoding="utf-8", errors="replace") as handle:
            for number, line in enumerate(handle):
                if line[:1].isalpha() and line.rstrip().endswith(") {"):
                    start = number
                elif line.startswith("}") and start is not None:
                    longest = max(longest, number - start)
                    start = None
    return longest


def runtime_objects(classes_mk):
    names, collecting = [], False
    with open(classes_mk, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith(("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW")):
                collecting = True
            elif collecting and line.strip().endswith("\\"):
                names.append(line.strip().rstrip("\\").strip())
            else:
                collecting = False
    return [name + ".o" for name in names if name]


class Runtime:
    """Run-time library objects shared by the builds of one run."""

    def __init__(self, folder):
        self.folder = folder
        self.lock = threading.Lock()
        if os.path.isdir(folder):
            shutil.rmtree(folder)
        os.makedirs(folder)

    def fetch(self, names, group_dir):
        with self.lock:
            for name in names:
                source = os.path.join(self.folder, name)
                if os.path.isfile(source):
                    shutil.copyfile(source, os.path.join(group_dir, name))

    def store(self, names, group_dir):
        with self.lock:
            for name in names:
                source = os.path.join(group_dir, name)
                if os.path.isfile(source) and not os.path.isfile(os.path.join(self.folder, name)):
                    shutil.copyfile(source, os.path.join(self.folder, name))


def run(test, binary, args):
    data_path = os.path.join(args.out, "data", f"{test.name}.dat")
    log_path = os.path.join(args.out, "runs", f"{test.name}.log")
    run_dir = os.path.join(args.out, "runs", test.name)
    plusargs = [f"+build_dir={run_dir}" if arg.startswith("+build_dir=") else arg
                for arg in test.plusargs]
    if os.path.exists(data_path):
        os.remove(data_path)
    # the whole model starts from random values, not only the module the line names
    random_init = ["+verilator+rand+reset+2"] if test.random_init else []
    command = [binary, f"+verilator+seed+{test.seed}", *random_init,
               f"+verilator+coverage+file+{data_path}", *plusargs]
    start = time.monotonic()
    code = run_logged(command, log_path, args.timeout)
    seconds = time.monotonic() - start

    if code is None:
        return f"timed out after {args.timeout} s ({log_path})", seconds
    lines = log_lines(log_path)
    failures = [line for line in lines if FAILURE_TEXT.search(line)]
    if code != 0:
        return f"exit code {code} ({log_path})", seconds
    if failures:
        return f"log reports: {failures[0].strip()} ({log_path})", seconds
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return f"no TEST PASSED line ({log_path})", seconds
    if not os.path.isfile(data_path):
        return f"no coverage data written ({log_path})", seconds
    return None, seconds


def census(build_list, census_dir, args):
    """Verilate one build list without a top and return the keys of its coverage points."""
    if os.path.isdir(census_dir):
        shutil.rmtree(census_dir)
    log_path = census_dir + ".log"
    command = [args.verilator, "--cc", "--timing", "--assert", "--coverage-line",
               "--coverage-user", "-Wno-fatal", "-Wno-MULTITOP", "-f", build_list,
               "--Mdir", census_dir]
    code = run_logged(command, log_path, args.build_timeout)
    if code != 0:
        return None, f"verilation of {build_list} failed ({log_path})"

    keys = set()
    for path in glob.glob(os.path.join(census_dir, "*.cpp")):
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                if "__vlCoverInsert(" not in line or ", first, " not in line:
                    continue
                match = INSERT_CALL.search(line)
                if not match:
                    return None, f"unparsed coverage point in {path}: {line.strip()[:120]}"
                source, number, column, page, comment, covered = match.groups()
                keys.add(point_key(source, number, column, page[2:], comment, covered))
    if not keys:
        return None, f"no coverage points found for {build_list} ({census_dir})"
    return keys, None


def point_key(source, line, column, kind, comment, covered):
    return (os.path.normpath(source), int(line), int(column), kind, comment, covered)


def read_data(path):
    counts = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            key = point_key(fields.get("f", ""), fields.get("l", "0"), fields.get("n", "0"),
                            fields.get("t", ""), fields.get("o", ""), fields.get("S", ""))
            counts[key] += int(match.group(2))
    return counts


def covered_lines(key):
    lines = []
    for part in key[5].split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def function_region(source, name):
    first = None
    with open(source, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if first is None and re.match(rf"\s*function\b.*\b{re.escape(name)}\s*\(", line):
                first = number
            elif first is not None and re.match(r"\s*endfunction\b", line):
                return first, number
    return None


def read_exclusions(path, rtl_files):
    """Lines of file, line or region (N, N-M or function:NAME), and reason."""
    exclusions, problems = [], []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split(None, 2)
            if not words:
                continue
            origin = f"{path}:{number}"
            if len(words) < 3:
                problems.append(f"{origin}: expected file, line or region, and reason")
                continue
            source, region, reason = words
            source = os.path.normpath(source)
            if source not in rtl_files:
                problems.append(f"{origin}: {source} is not an RTL file of the build lists")
                continue
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", region)
            if match:
                bounds = int(match.group(1)), int(match.group(2) or match.group(1))
            elif region.startswith("function:"):
                bounds = function_region(source, region.split(":", 1)[1])
                if not bounds:
                    problems.append(f"{origin}: no {region} in {source}")
                    continue
            else:
                problems.append(f"{origin}: {region} is not a line or a region")
                continue
            exclusions.append((origin, source, bounds[0], bounds[1], reason.strip()))
    return exclusions, problems


def excluded_by(key, exclusions):
    lines = covered_lines(key) or [key[1]]
    for exclusion in exclusions:
        _, source, first, last, _ = exclusion
        if key[0] == source and all(first <= line <= last for line in lines):
            return exclusion
    return None


def return_arm(key, text):
    lines = covered_lines(key)
    if not lines or lines[-1] > len(text):
        return False
    body = " ".join(text[line - 1].strip() for line in lines)
    if key[4] == "case":
        body = body.split(":", 1)[-1]
    elif key[4] in ("if", "elsif", "else"):
        body = re.split(r"\bbegin\b", body, 1)[-1]
    return re.match(r"\s*return\b", body) is not None


def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else parts[0]


def score(counts, files):
    """Per file: executed and total lines, taken and total arms, hit and total cover points."""
    per_file = {}
    line_points = collections.defaultdict(list)
    for key, count in counts.items():
        source = key[0]
        if source not in files:
            continue
        entry = per_file.setdefault(source, {"lines": {}, "arms": {}, "user": {}})
        kind, comment = key[3], key[4]
        if kind == "user":
            entry["user"][key] = count
            continue
        if kind not in ("line", "branch"):
            continue
        if kind == "branch" or comment in ARM_COMMENTS:
            entry["arms"][key] = count
        if comment not in EXPRESSION_ARMS:
            for line in covered_lines(key):
                line_points[(source, line)].append(count)

    # a line counts as executed when every block or arm that holds it ran
    for (source, line), point_counts in line_points.items():
        per_file[source]["lines"][line] = min(point_counts)
    return per_file


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per run")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds per build")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and arms")
    parser.add_argument("--rtl-list", action="append", default=[],
                        help="build file list whose RTL is scored (repeat)")
    parser.add_argument("--exclude-under", default="rtl/macros",
                        help="folder of simulation models left out of the score")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--waiver", dest="waivers", action="append", default=[],
                        help="extra Verilator warning option for the testbench builds")
    parser.add_argument("--opt-fast", default="-Og",
                        help="C++ optimization of the models' hot code")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("lists", nargs="*")
    args = parser.parse_args()

    start = time.monotonic()
    failures = []
    for folder in ("build", "runs", "data", "census"):
        os.makedirs(os.path.join(args.out, folder), exist_ok=True)
    for path in glob.glob(os.path.join(args.out, "data", "*.dat")):
        os.remove(path)

    tests, known, problems = parse_lists(args.lists)
    failures += problems
    if not tests:
        failures.append("no test line found")

    # scored files
    rtl_files, unit_order = set(), []
    skip = os.path.normpath(args.exclude_under) + os.sep
    for build_list in args.rtl_list:
        try:
            sources = list_sources(build_list)
        except OSError as error:
            failures.append(f"{build_list}: {error}")
            continue
        for source in sources:
            if source.startswith("rtl" + os.sep) and not source.startswith(skip):
                if not os.path.isfile(source):
                    failures.append(f"{build_list}: no file {source}")
                rtl_files.add(source)
                if unit_of(source) not in unit_order:
                    unit_order.append(unit_of(source))
    if not rtl_files:
        failures.append("no RTL file to score")

    groups = collections.OrderedDict()
    for test in tests:
        groups.setdefault((test.filelist, test.top), []).append(test)

    def size(group):
        try:
            return sum(os.path.getsize(path) for path in list_sources(group[0])
                       if os.path.isfile(path))
        except OSError:
            return 0

    lock = threading.Lock()
    results = {}
    census_keys = set()

    runtime = Runtime(os.path.join(args.out, "runtime"))

    def build_group(index, group):
        group_dir = os.path.join(args.out, "build", f"{index:02d}_{group[1]}")
        reason, seconds = build(group_dir, group[0], group[1], runtime, args)
        with lock:
            label = f"{group[0]} {group[1]}"
            if reason:
                print(f"FAIL build {label} {seconds:.0f} s: {reason}", flush=True)
            else:
                print(f"built {label} {seconds:.0f} s", flush=True)
        return group, group_dir, reason

    def run_test(test, binary):
        reason, seconds = run(test, binary, args)
        with lock:
            results[test.name] = reason
            if reason:
                print(f"FAIL {test.name} {seconds:.1f} s: {reason}", flush=True)
            else:
                print(f"PASS {test.name} {seconds:.1f} s", flush=True)

    def take_census(build_list):
        name = os.path.splitext(os.path.basename(build_list))[0]
        keys, reason = census(build_list, os.path.join(args.out, "census", name), args)
        with lock:
            if reason:
                failures.append(reason)
                print(f"FAIL census {build_list}: {reason}", flush=True)
            else:
                census_keys.update(keys)
                print(f"census {build_list} {len(keys)} points", flush=True)

    # builds, largest first; runs join the queue as their binary appears
    order = sorted(groups, key=size, reverse=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = {pool.submit(build_group, index, group)
                   for index, group in enumerate(order)}
        pending |= {pool.submit(take_census, build_list) for build_list in args.rtl_list}
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                outcome = future.result()
                if not outcome:
                    continue
                group, group_dir, reason = outcome
                if reason:
                    for test in groups[group]:
                        results[test.name] = reason
                        print(f"FAIL {test.name}: not built", flush=True)
                    continue
                for test in groups[group]:
                    pending.add(pool.submit(run_test, test, os.path.join(group_dir, "sim")))

    failed_tests = sorted(name for name, reason in results.items() if reason)
    passed = len(results) - len(failed_tests)
    failures += [f"test {name}: {results[name]}" for name in failed_tests]

    # merge
    data_files = sorted(glob.glob(os.path.join(args.out, "data", "*.dat")))
    merged = os.path.join(args.out, "merged.dat")
    counts = collections.Counter()
    if data_files:
        code = run_logged([args.verilator_coverage, "--write", merged, *data_files],
                          os.path.join(args.out, "merge.log"), args.build_timeout)
        if code != 0 or not os.path.isfile(merged):
            failures.append(f"merge failed ({os.path.join(args.out, 'merge.log')})")
        else:
            try:
                counts = read_data(merged)
            except ValueError as error:
                failures.append(str(error))
            run_logged([args.verilator_coverage, "--annotate", os.path.join(args.out, "annotated"),
                        "--annotate-min", "1", merged],
                       os.path.join(args.out, "annotate.log"), args.build_timeout)
    else:
        failures.append("no coverage data")

    # points of the build lists that no test built count as never reached
    unregistered = {key for key in census_keys if key not in counts}
    unregistered_lines = {(key[0], line) for key in unregistered for line in covered_lines(key)}
    unregistered_lines -= {(key[0], line) for key in counts for line in covered_lines(key)}
    for key in census_keys:
        counts[key] += 0

    exclusions, problems = read_exclusions(args.exclusions, rtl_files) \
        if os.path.isfile(args.exclusions) else ([], [f"no exclusion file {args.exclusions}"])
    failures += problems

    per_file = score(counts, rtl_files)
    used = collections.Counter()
    for source, entry in per_file.items():
        for measure in ("arms", "user"):
            for key in list(entry[measure]):
                exclusion = excluded_by(key, exclusions)
                if exclusion:
                    used[exclusion[0]] += 1
                    if entry[measure][key]:
                        failures.append(f"{exclusion[0]}: excluded {source}:{key[1]} "
                                        f"({key[4]}) was reached {entry[measure][key]} times")
                    del entry[measure][key]
        for line in list(entry["lines"]):
            for origin, path, first, last, _ in exclusions:
                if path == source and first <= line <= last:
                    used[origin] += 1
                    if entry["lines"][line]:
                        failures.append(f"{origin}: excluded {source}:{line} was executed")
                    del entry["lines"][line]
                    break
    for origin, *_ in exclusions:
        if not used[origin]:
            failures.append(f"{origin}: the exclusion matches no coverage point")

    # modules of instances and continuous assignments only have no point
    pointless = sorted(source for source in rtl_files if source not in per_file)

    # table
    rows = collections.OrderedDict((unit, [0, 0, 0, 0, 0, 0]) for unit in unit_order)
    uncovered = []
    notes = collections.Counter()
    sources = {}

    def note(key, line=None):
        if line is not None:
            if (key, line) in unregistered_lines:
                notes["lines that no test build registers"] += 1
                return " (no test build registers it)"
            return ""
        if key in unregistered:
            notes["arms that no test build registers"] += 1
            return " (no test build registers it)"
        text = sources.setdefault(key[0], open(key[0], encoding="utf-8").read().splitlines())
        if return_arm(key, text):
            notes["arms of a lone return statement"] += 1
            return " (a lone return statement, which Verilator does not count)"
        return ""

    for source in sorted(per_file):
        entry = per_file[source]
        row = rows.setdefault(unit_of(source), [0, 0, 0, 0, 0, 0])
        row[0] += sum(1 for count in entry["lines"].values() if count)
        row[1] += len(entry["lines"])
        row[2] += sum(1 for count in entry["arms"].values() if count)
        row[3] += len(entry["arms"])
        row[4] += sum(1 for count in entry["user"].values() if count)
        row[5] += len(entry["user"])
        for line, count in sorted(entry["lines"].items()):
            if not count:
                uncovered.append(f"{source}:{line}: line{note(source, line)}")
        for key, count in sorted(entry["arms"].items()):
            if not count:
                uncovered.append(f"{source}:{key[1]}: {key[4]} arm (column {key[2]}){note(key)}")
        for key, count in sorted(entry["user"].items()):
            if not count:
                uncovered.append(f"{source}:{key[1]}: cover {key[4]}")
    total = [sum(row[index] for row in rows.values()) for index in range(6)]

    table = [f"{'unit':<10} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'covers':>9}"]
    for unit, row in list(rows.items()) + [("total", total)]:
        table.append(f"{unit:<10} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):>6} "
                     f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):>6} "
                     f"{row[4]:>4}/{row[5]:<4}")
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(uncovered) + "\n")

    line_share = 100.0 * total[0] / total[1] if total[1] else 0.0
    arm_share = 100.0 * total[2] / total[3] if total[3] else 0.0
    if line_share < args.target:
        failures.append(f"line coverage {line_share:.1f}% is below {args.target:.0f}%")
    if arm_share < args.target:
        failures.append(f"branch coverage {arm_share:.1f}% is below {args.target:.0f}%")

    minutes = (time.monotonic() - start) / 60.0
    report = table + [
        "",
        f"{len(groups)} builds, {passed} runs passed, {len(failed_tests)} failed, "
        f"{len(known)} known issues not run, {len(exclusions)} exclusions",
        f"files without a coverage point: {' '.join(pointless) or 'none'}",
        *[f"missed {name}: {count}" for name, count in sorted(notes.items())],
        f"uncovered lines, arms and covers: {os.path.join(args.out, 'uncovered.txt')}",
        f"{minutes:.1f} minutes on {args.jobs} jobs",
    ]
    print("\n".join(report))
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report + [""] + [f"FAIL {failure}" for failure in failures]) + "\n")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
