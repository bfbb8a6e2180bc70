#!/usr/bin/env python3
"""Line and branch coverage of the RTL over every test line, measured with Verilator."""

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
    r"^(ERROR|FATAL):|^%(Error|Fatal)|assertion .*failed|TEST FAILED|"
    r"Segmentation fault|core dumped", re.IGNORECASE)

# --binary without its build step, which make runs later
VERILATE_OPTIONS = [
    "--main", "--exe", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal",
]

# gcc needs minutes to optimize a function this long (a testbench's inlined initial block)
LONG_FUNCTION = 60000

# source bytes per compiled chunk of a model
CHUNK_BYTES = 3000000

# decision arms, whichever page Verilator files them under
ARM_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
EXPRESSION_ARMS = {"cond_then", "cond_else"}
USER_KINDS = {"user", "covergroup"}

INSERT_CALL = re.compile(
    r'__vlCoverInsert\([^,]+, first, (?:true|false), "([^"]*)", (\d+), (\d+), "[^"]*", '
    r'"([^"/]*)/[^"]*", "([^"]*)", "([^"]*)"')


class Test:
    def __init__(self, origin, name, filelist, top, seed, plusargs, random_init):
        self.origin = origin
        self.name = name
        self.filelist = filelist
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.random_init = random_init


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
    words = []
    with open(filelist, encoding="utf-8") as handle:
        for line in handle:
            words += line.split("//", 1)[0].split("#", 1)[0].split()
    sources, index = [], 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            if words[index + 1] not in seen:
                seen.add(words[index + 1])
                sources += list_sources(words[index + 1], seen)
            index += 2
            continue
        if not word.startswith(("+", "-")):
            sources.append(os.path.normpath(word))
        index += 1
    return sources


def run_logged(command, log_path, timeout):
    with open(log_path, "w", encoding="utf-8", errors="replace") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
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


def make_lists(classes_mk):
    lists, name = collections.defaultdict(list), None
    with open(classes_mk, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"(\w+) \+= \\$", line.rstrip())
            if match:
                name = match.group(1)
            elif name and line.rstrip().endswith("\\"):
                lists[name].append(line.strip().rstrip("\\").strip())
            else:
                name = None
    return lists


def chunks(model_dir, prefix, kind, names):
    groups, size = [[]], 0
    for name in names:
        if size > CHUNK_BYTES:
            groups.append([])
            size = 0
        groups[-1].append(name)
        size += os.path.getsize(os.path.join(model_dir, name + ".cpp"))
    chunk_names = []
    for index, members in enumerate(group for group in groups if group):
        chunk = f"{prefix}__Chunk_{kind}_{index}"
        with open(os.path.join(model_dir, chunk + ".cpp"), "w", encoding="utf-8") as handle:
            handle.writelines(f'#include "{member}.cpp"\n' for member in members)
        chunk_names.append(chunk)
    return chunk_names


def longest_function(model_dir):
    longest = 0
    for path in glob.glob(os.path.join(model_dir, "*.cpp")):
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


class Runtime:
    """Objects of the run-time library, compiled once and linked into every model."""

    def __init__(self, folder):
        self.folder = folder
        self.lock = threading.Lock()
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)

    def fetch(self, names, model_dir):
        with self.lock:
            for name in names:
                if os.path.isfile(os.path.join(self.folder, name)):
                    shutil.copyfile(os.path.join(self.folder, name), os.path.join(model_dir, name))

    def store(self, names, model_dir):
        with self.lock:
            for name in names:
                source = os.path.join(model_dir, name)
                if os.path.isfile(source) and not os.path.isfile(os.path.join(self.folder, name)):
                    shutil.copyfile(source, os.path.join(self.folder, name))


def build(model_dir, filelist, top, random_init, runtime, args):
    log_path = model_dir + ".log"
    shutil.rmtree(model_dir, ignore_errors=True)
    start = time.monotonic()

    # random initial values need a model of their own, as the option changes every other test
    initial = ["--x-initial", "unique"] if random_init else []
    command = [args.verilator, *VERILATE_OPTIONS, *initial, "-f", filelist, "--top-module", top,
               "--Mdir", model_dir, "-o", "sim"]
    code = run_logged(command, log_path, args.build_timeout)

    prefix = "V" + top
    if code == 0 and os.path.isfile(os.path.join(model_dir, prefix + ".mk")):
        lists = make_lists(os.path.join(model_dir, prefix + "_classes.mk"))
        objects = [name + ".o" for name in lists["VM_GLOBAL_FAST"] + lists["VM_GLOBAL_SLOW"]]
        runtime.fetch(objects, model_dir)

        # a large model is hundreds of small files that would each parse the headers
        # again, so they are compiled in a few chunks
        fast = chunks(model_dir, prefix, "fast",
                      lists["VM_CLASSES_FAST"] + lists["VM_SUPPORT_FAST"])
        slow = chunks(model_dir, prefix, "slow",
                      lists["VM_CLASSES_SLOW"] + lists["VM_SUPPORT_SLOW"])
        optimization = "-O0" if longest_function(model_dir) > LONG_FUNCTION else args.opt_fast
        command = ["make", "-C", model_dir, "-f", prefix + ".mk", f"OPT_FAST={optimization}",
                   "VM_PARALLEL_BUILDS=1", f"VM_CLASSES_FAST={' '.join(fast)}",
                   f"VM_CLASSES_SLOW={' '.join(slow)}", "VM_SUPPORT_FAST=", "VM_SUPPORT_SLOW="]

        # a few chunks parse the headers faster than the precompiled header is made,
        # so its rules are pointed at an empty file
        if len(fast) + len(slow) <= 4:
            empty = prefix + "__none.h"
            open(os.path.join(model_dir, empty), "w", encoding="utf-8").close()
            command += [f"VK_PCH_H={empty}", "VK_PCH_I_FAST=", "VK_PCH_I_SLOW="]

        code = run_logged(command, log_path + ".make", args.build_timeout)
        if code == 0:
            runtime.store(objects, model_dir)
    seconds = time.monotonic() - start

    if code is None:
        return f"build timed out after {args.build_timeout} s ({log_path})", seconds
    if code != 0 or not os.path.isfile(os.path.join(model_dir, "sim")):
        lines = log_lines(log_path)
        if os.path.isfile(log_path + ".make"):
            lines += log_lines(log_path + ".make")
        errors = [line for line in lines if line.startswith("%Error") or " error:" in line]
        return f"build failed: {errors[0] if errors else f'exit code {code}'} ({log_path})", seconds

    # the objects are large and never used again
    for pattern in ("*.o", "*.gch", "*.a"):
        for path in glob.glob(os.path.join(model_dir, pattern)):
            os.remove(path)
    return None, seconds


def run(test, binary, args):
    data_path = os.path.join(args.out, "data", f"{test.name}.dat")
    log_path = os.path.join(args.out, "runs", f"{test.name}.log")

    # frame dumps go to this run's folder, not to the simulator's
    run_dir = os.path.join(args.out, "runs", test.name)
    plusargs = [f"+build_dir={run_dir}" if arg.startswith("+build_dir=") else arg
                for arg in test.plusargs]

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
    """Coverage points of one build list, read from its verilated sources."""
    if not args.rescore:
        shutil.rmtree(census_dir, ignore_errors=True)
        command = [args.verilator, "--cc", "--timing", "--assert", "--coverage-line",
                   "--coverage-user", "-Wno-fatal", "-Wno-MULTITOP", "-f", build_list,
                   "--Mdir", census_dir]
        if run_logged(command, census_dir + ".log", args.build_timeout) != 0:
            return None, f"verilation of {build_list} failed ({census_dir}.log)"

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
        return None, f"no coverage point found for {build_list} ({census_dir})"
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
                            fields.get("t", ""), fields.get("o") or fields.get("bin", ""),
                            fields.get("S", ""))
            counts[key] += int(match.group(2))
    return counts


def covered_lines(key):
    lines = []
    for part in key[5].split(","):
        if part:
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
    """Lines of file, region and reason.

    A region is N, N-M or function:NAME. N~TEXT also requires TEXT on line N, so
    that an edit above the line cannot move the exclusion onto other code.
    """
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
            region, _, anchor = region.partition("~")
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

            if anchor:
                with open(source, encoding="utf-8") as handle_source:
                    text = handle_source.read().splitlines()
                if bounds[0] > len(text) or anchor not in text[bounds[0] - 1]:
                    problems.append(
                        f"{origin}: line {bounds[0]} of {source} no longer holds {anchor}")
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
    """Per file: line counts, arm counts and cover point counts."""
    per_file = {}
    line_points = collections.defaultdict(list)
    for key, count in counts.items():
        source, kind, comment = key[0], key[3], key[4]
        if source not in files:
            continue
        entry = per_file.setdefault(source, {"lines": {}, "arms": {}, "user": {}})
        if kind in USER_KINDS:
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


def apply_exclusions(per_file, exclusions):
    used, failures = collections.Counter(), []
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
    return failures


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per run")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds per build")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of arms")
    parser.add_argument("--rtl-list", action="append", default=[],
                        help="build file list whose RTL is scored (repeat for each build)")
    parser.add_argument("--exclude-under", default="rtl/macros",
                        help="folder of simulation models left out of the score")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-under", default="dv/tb",
                        help="folder of the top-level testbench, whose covergroups are the plan's")
    parser.add_argument("--opt-fast", default="-Og", help="C++ optimization of the models")
    parser.add_argument("--rescore", action="store_true",
                        help="score the data of an earlier run again while editing exclusions")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("lists", nargs="*", help="tests.txt files")
    args = parser.parse_args()

    start = time.monotonic()
    failures = []
    if args.rescore:
        failures.append("rescore only: nothing was built or run")
    else:
        for folder in ("build", "runs", "data"):
            shutil.rmtree(os.path.join(args.out, folder), ignore_errors=True)
    for folder in ("build", "runs", "data", "census"):
        os.makedirs(os.path.join(args.out, folder), exist_ok=True)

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

    # one model per file list, top and initial state
    groups = collections.OrderedDict()
    for test in tests:
        groups.setdefault((test.filelist, test.top, bool(test.random_init)), []).append(test)

    def source_bytes(group):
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
        suffix = "_random_init" if group[2] else ""
        model_dir = os.path.join(args.out, "build", f"{index:02d}_{group[1]}{suffix}")
        reason, seconds = build(model_dir, group[0], group[1], group[2], runtime, args)
        label = f"{group[0]} {group[1]}" + (" random initial state" if group[2] else "")
        with lock:
            if reason:
                print(f"FAIL build {label} {seconds:.0f} s: {reason}", flush=True)
            else:
                print(f"built {label} {seconds:.0f} s", flush=True)
        return group, model_dir, reason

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

    # largest models first; runs join the queue as their models appear
    order = sorted(groups, key=source_bytes, reverse=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = set()
        if not args.rescore:
            pending = {pool.submit(build_group, index, group) for index, group in enumerate(order)}
        pending |= {pool.submit(take_census, build_list) for build_list in args.rtl_list}
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                outcome = future.result()
                if not outcome:
                    continue
                group, model_dir, reason = outcome
                for test in groups[group]:
                    if reason:
                        results[test.name] = "not built"
                        print(f"FAIL {test.name}: not built", flush=True)
                    else:
                        pending.add(pool.submit(run_test, test, os.path.join(model_dir, "sim")))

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

    # points of the build lists that no test model holds count as never reached
    unregistered = {key for key in census_keys if key not in counts}
    unregistered_lines = {(key[0], line) for key in unregistered for line in covered_lines(key)}
    unregistered_lines -= {(key[0], line) for key in counts for line in covered_lines(key)}
    for key in census_keys:
        counts[key] += 0

    # the test plan's cover points are the covergroups of the top-level testbench
    plan_under = os.path.normpath(args.cover_under) + os.sep
    plan_points = {key: count for key, count in counts.items()
                   if key[3] in USER_KINDS and key[0].startswith(plan_under)}
    plan_hit = sum(1 for count in plan_points.values() if count)
    if not plan_points:
        failures.append(f"no cover point of the test plan was collected (none under {plan_under})")
    elif plan_hit < len(plan_points):
        failures.append(f"{len(plan_points) - plan_hit} cover points of the test plan were missed")

    if os.path.isfile(args.exclusions):
        exclusions, problems = read_exclusions(args.exclusions, rtl_files)
    else:
        exclusions, problems = [], [f"no exclusion file {args.exclusions}"]
    failures += problems
    per_file = score(counts, rtl_files)
    failures += apply_exclusions(per_file, exclusions)

    # modules of instances and continuous assignments only have no point
    pointless = sorted(source for source in rtl_files if source not in per_file)

    # table and misses
    rows = collections.OrderedDict((unit, [0] * 6) for unit in unit_order)
    uncovered, notes, texts = [], collections.Counter(), {}

    def note(source, key=None, line=None):
        if key is None:
            if (source, line) in unregistered_lines:
                notes["lines that no test model holds"] += 1
                return " (no test model holds it)"
            return ""
        if key in unregistered:
            notes["arms that no test model holds"] += 1
            return " (no test model holds it)"
        text = texts.setdefault(source, open(source, encoding="utf-8").read().splitlines())
        if return_arm(key, text):
            notes["arms of a lone return statement"] += 1
            return " (a lone return statement, which Verilator does not count)"
        return ""

    for source in sorted(per_file):
        entry = per_file[source]
        row = rows.setdefault(unit_of(source), [0] * 6)
        for index, measure in enumerate(("lines", "arms", "user")):
            row[2 * index] += sum(1 for count in entry[measure].values() if count)
            row[2 * index + 1] += len(entry[measure])
        for line, count in sorted(entry["lines"].items()):
            if not count:
                uncovered.append(f"{source}:{line}: line{note(source, line=line)}")
        for key, count in sorted(entry["arms"].items()):
            if not count:
                uncovered.append(f"{source}:{key[1]}: {key[4]} arm, column {key[2]}"
                                 f"{note(source, key=key)}")
        for key, count in sorted(entry["user"].items()):
            if not count:
                uncovered.append(f"{source}:{key[1]}: cover {key[4]}")
    for key, count in sorted(plan_points.items()):
        if not count:
            uncovered.append(f"{key[0]}:{key[1]}: test plan cover point {key[4]}")
    total = [sum(row[index] for row in rows.values()) for index in range(6)]
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("".join(line + "\n" for line in uncovered))

    table = [f"{'unit':<10} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'covers':>9}"]
    for unit, row in list(rows.items()) + [("total", total)]:
        table.append(f"{unit:<10} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):>6} "
                     f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):>6} "
                     f"{row[4]:>4}/{row[5]:<4}")

    for name, hit, points in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        share = 100.0 * hit / points if points else 0.0
        if share < args.target:
            failures.append(f"{name} coverage {share:.1f}% is below {args.target:.0f}%")

    times = os.times()
    report = table + [
        "",
        f"{len(groups)} models, {passed} runs passed, {len(failed_tests)} failed, "
        f"{len(known)} known issues not run, {len(exclusions)} exclusions",
        f"cover points of the test plan: {plan_hit}/{len(plan_points)}",
        f"files without a coverage point: {' '.join(pointless) or 'none'}",
        *[f"missed {name}: {count}" for name, count in sorted(notes.items())],
        f"uncovered lines, arms and covers: {os.path.join(args.out, 'uncovered.txt')}",
        f"{(time.monotonic() - start) / 60.0:.1f} minutes on {args.jobs} jobs, "
        f"{(times.children_user + times.children_system) / 60.0:.1f} processor minutes",
    ]
    print("\n".join(report))
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report + [""] + [f"FAIL {failure}" for failure in failures]) + "\n")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
