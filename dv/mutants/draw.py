#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Candidate lines are the logic lines of rtl/<unit>/*.sv. shuf, fed a fixed
random source, orders each unit's control and data lines, and every drawn line
takes one operator of a fixed list, chosen by row number among those that
change its text.
A later draw appends rows and never rewrites the ones already in the table.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

UNITS = ["ctrl", "work", "sched", "fetch", "framer", "path", "tracker", "cc", "rx", "deliver",
         "feedback"]
ROWS = 30
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "status", "old", "new",
           "note"]

SKIP_START = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|parameter|localparam|"
    r"typedef|import|module|endmodule|function|endfunction|task|endtask|generate|endgenerate|"
    r"always_ff|always_comb|always_latch|always|initial|final|begin|endcase|`|\.|\$|"
    r"for\s*\(\s*genvar)\b|^end\b(?!\s+else\s+if)|^[)}]")
DECLARATION = re.compile(
    r"[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*(\s*,\s*\w+(\s*\[[^\]]*\])*)*\s*;")
CASE_LABEL = re.compile(r"^((?:[\w']+(?:::\w+)?)(?:\s*,\s*[\w']+(?:::\w+)?)*)\s*:(?!:)\s*(.*)$")
ASSIGNMENT = re.compile(
    r"^(assign\s+)?((?:\{[^}]*\})|(?:[\w.]+(?:\s*\[[^\]]*\])*(?:\.[\w.]+(?:\s*\[[^\]]*\])*)*))"
    r"\s*(<=|=)(?!=)\s*(.*)$")
CONDITION = re.compile(
    r"^(?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?(if|case|casez|for|while)\s*\(")
SIGNAL = re.compile(r"(?<![\w'$])[a-z]\w*")
CONTROL_NAME = re.compile(
    r"valid|ready|vld|rdy|state|fsm|busy|full|empty|count|cnt|credit|grant|gnt|req|(^|_)en(_|$)|"
    r"enable|gate|open|hold|stall|stop|start|done|last|first|flush|pop|push|(^|_)we(_|$)|sel|src|"
    r"kill|clr|clear|turn|room|pending|wait|allow|(^|_)ok(_|$)|fire|take|accept|err|timeout|"
    r"expire|retry|head|tail|ptr|phase|mode|lock|idle|arm|tick|due|free|alloc|overflow|drop|"
    r"flag|live|hit|miss|irq")


def strip_comment(line, in_block):
    out, position = [], 0
    while position < len(line):
        if in_block:
            end = line.find("*/", position)
            if end < 0:
                return "".join(out), True
            position, in_block = end + 2, False
        elif line.startswith("//", position):
            break
        elif line.startswith("/*", position):
            in_block, position = True, position + 2
        elif line[position] == '"':
            end = line.find('"', position + 1)
            end = len(line) if end < 0 else end + 1
            out.append(line[position:end])
            position = end
        else:
            out.append(line[position])
            position += 1
    return "".join(out), in_block


def paren_depth(text):
    return text.count("(") - text.count(")")


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


class Region:
    """Where in a line a fault may go: the expression and its kind."""

    def __init__(self, kind, start, end, lhs=None, condition=None):
        self.kind = kind
        self.start = start
        self.end = end
        self.lhs = lhs
        self.condition = condition


def line_region(code):
    """Return the expression region of one logic line, or None."""
    stripped = code.strip()
    offset = len(code) - len(code.lstrip())
    match = CONDITION.match(stripped)
    if match:
        open_at = stripped.index("(", match.start(1))
        close_at = matching_paren(stripped, open_at)
        keyword = match.group(1)
        if close_at < 0:
            return Region("open_condition", offset + open_at + 1, len(code))
        return Region(keyword, offset + open_at + 1, offset + close_at,
                      condition=(offset + open_at, offset + close_at + 1))
    if stripped.startswith("return "):
        return Region("return", offset + len("return "), len(code))
    label = CASE_LABEL.match(stripped)
    body, body_at = stripped, 0
    if label and "?" not in label.group(1):
        body_at = label.start(2)
        body = label.group(2)
        if not body or body.startswith("begin"):
            return None
    match = ASSIGNMENT.match(body)
    if match:
        start = offset + body_at + match.start(4)
        return Region("assignment", start, len(code), lhs=match.group(2).strip())
    if label and body_at:
        return None
    return Region("continuation", offset, len(code))


def masked(code, region):
    """Copy of the line with brackets, strings and casts blanked outside the region."""
    chars = list(code)
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        inside = region.start <= index < region.end
        if not inside or (depth > 0 and char not in "[]"):
            chars[index] = "\0"
        if char == "]":
            depth = max(0, depth - 1)
    return "".join(chars)


def replace_at(code, start, end, text):
    return code[:start] + text + code[end:]


def first_token(code, region, pattern, avoid_before="", avoid_after=""):
    view = masked(code, region)
    for match in re.finditer(pattern, view):
        before = view[match.start() - 1] if match.start() > 0 else " "
        after = view[match.end()] if match.end() < len(view) else " "
        if before in avoid_before or after in avoid_after:
            continue
        return match.start(), match.end()
    return None


def op_eq_ne(code, region):
    found = first_token(code, region, r"==|!=", avoid_before="=!<>", avoid_after="=")
    if not found:
        return None
    token = code[found[0]:found[1]]
    return replace_at(code, found[0], found[1], "!=" if token == "==" else "==")


def op_and_or(code, region):
    found = first_token(code, region, r"&&|\|\|", avoid_before="&|", avoid_after="&|")
    if not found:
        return None
    token = code[found[0]:found[1]]
    return replace_at(code, found[0], found[1], "||" if token == "&&" else "&&")


def op_invert(code, region):
    if region.condition is None or region.kind not in ("if", "while"):
        return None
    start, end = region.condition
    inner = code[start + 1:end - 1].strip()
    if not inner:
        return None
    return replace_at(code, start, end, f"(!({inner}))")


def op_add_sub(code, region):
    found = first_token(code, region, r"[+-]", avoid_before="+-", avoid_after="+-:=>")
    if not found:
        return None
    token = code[found[0]:found[1]]
    view = masked(code, region)
    previous = view[:found[0]].rstrip()
    if not previous or previous[-1] in "(=?:,{&|!~^<>*/%\0":
        return None
    return replace_at(code, found[0], found[1], "-" if token == "+" else "+")


SIZED = re.compile(r"(?<![\w'$.])(\d+)'([sS]?)([dDbBhH])([0-9a-fA-F_]+)(?![\w'])")
BARE = re.compile(r"(?<![\w'$.])(\d+)(?![\w'.])")
FILL = re.compile(r"(?<![\w'$.])'([01])(?![\w'])")


def bumped(value, width):
    if width is not None and value + 1 >= 1 << width:
        return value - 1
    return value + 1


def op_constant(code, region):
    view = masked(code, region)
    candidates = []
    for match in SIZED.finditer(view):
        width, base, digits = int(match.group(1)), match.group(3).lower(), match.group(4)
        radix = {"d": 10, "b": 2, "h": 16}[base]
        try:
            value = int(digits.replace("_", ""), radix)
        except ValueError:
            continue
        new_value = bumped(value, width)
        if new_value < 0:
            continue
        text = {"d": str(new_value), "b": format(new_value, "b"), "h": format(new_value, "x")}[base]
        candidates.append((match.start(), match.end(),
                           f"{match.group(1)}'{match.group(2)}{match.group(3)}{text}"))
    for match in BARE.finditer(view):
        if view[match.end():match.end() + 1] == "'":
            continue
        candidates.append((match.start(), match.end(), str(int(match.group(1)) + 1)))
    for match in FILL.finditer(view):
        candidates.append((match.start(), match.end(), "'0" if match.group(1) == "1" else "'1"))
    if not candidates:
        return None
    start, end, text = min(candidates)
    return replace_at(code, start, end, text)


def op_compare(code, region):
    found = first_token(code, region, r"<=|>=|<|>", avoid_before="<>=-", avoid_after="<>=")
    if not found:
        return None
    token = code[found[0]:found[1]]
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[token]
    return replace_at(code, found[0], found[1], swap)


def logic_targets(text):
    """Names declared as plain logic or bit in a file, the only safe stuck targets."""
    names = set()
    for match in re.finditer(r"\b(?:input|output)?\s*(?:logic|bit)\b([^;()\n]*?)(?:[;,)]|$)", text,
                             re.MULTILINE):
        tail = re.sub(r"\[[^\]]*\]", " ", match.group(1))
        names.update(re.findall(r"\b[a-z]\w*\b", tail))
    return names


def stuck(code, region, value, targets):
    if region.kind != "assignment" or not code.rstrip().endswith(";"):
        return None
    base = re.match(r"\w+", region.lhs)
    if base is None or base.group(0) not in targets or "." in region.lhs or "{" in region.lhs:
        return None
    rhs = code[region.start:code.rstrip().rindex(";")].strip()
    if paren_depth(rhs) != 0 or not SIGNAL.search(rhs) or rhs == value:
        return None
    return code[:region.start] + value + ";" + code[len(code.rstrip()):]


def op_stuck(code, region, targets, rotation):
    return stuck(code, region, "'1" if rotation % 2 else "'0", targets)


def operand_end(view, start, stops):
    depth, index = 0, start
    while index < len(view):
        char = view[index]
        if char in "({[":
            depth += 1
        elif char in ")}]":
            if depth == 0:
                return index
            depth -= 1
        elif depth == 0:
            for stop in stops:
                if view.startswith(stop, index):
                    return index
            if char in "?:,;" and not view.startswith("::", index) and view[index - 1] != ":":
                return index
        index += 1
    return index


def op_drop_or(code, region):
    exact = masked(code, region)
    view = exact.replace("\0", " ")
    index = region.start
    while index < region.end:
        if view[index] != "|":
            index += 1
            continue
        logical = view.startswith("||", index)
        token_end = index + (2 if logical else 1)
        previous = exact[:index].rstrip(" ")
        binary = previous and (previous[-1].isalnum() or previous[-1] in "_)]}'")
        if not binary or view[token_end:token_end + 1] in ("=", "|"):
            index = token_end
            continue
        stops = ["||"] if logical else ["||", "&&", "|"]
        end = operand_end(view, token_end, stops)
        if code[token_end:end].strip():
            rest = code[end:].lstrip()
            gap = " " if rest and rest[0] not in ")]};," else ""
            return code[:len(code[:index].rstrip())] + gap + rest
        index = token_end
    return None


OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("and_or", op_and_or),
    ("invert_condition", op_invert),
    ("add_sub", op_add_sub),
    ("constant_off_by_one", op_constant),
    ("compare_bound", op_compare),
    ("stuck", op_stuck),
    ("drop_or_term", op_drop_or),
]


def apply_operator(name, code, region, targets, rotation=0):
    function = dict(OPERATORS)[name]
    if name == "stuck":
        return function(code, region, targets, rotation)
    return function(code, region)


def control_name(text):
    return any(CONTROL_NAME.search(word) for word in re.findall(r"[A-Za-z_]\w*", text))


def scan_file(path):
    """Yield (number, text, region, class) for every logic line of one file."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    in_block = False
    skip_depth = 0
    skip_until_close = None
    statement_class = None
    statement_open = False
    for number, raw in enumerate(lines, 1):
        code, in_block = strip_comment(raw, in_block)
        stripped = code.strip()
        if not stripped:
            continue

        # port lists, typedefs and macro calls
        if skip_until_close == "header":
            if stripped.endswith(");"):
                skip_until_close = None
            continue
        if skip_until_close == "brace":
            skip_depth += stripped.count("{") - stripped.count("}")
            if skip_depth <= 0:
                skip_until_close = None
            continue
        if skip_until_close == "paren":
            skip_depth += paren_depth(stripped)
            if skip_depth <= 0:
                skip_until_close = None
            continue
        if re.match(r"^module\b", stripped):
            if not stripped.endswith(");"):
                skip_until_close = "header"
            continue
        if stripped.startswith("typedef") and "{" in stripped:
            skip_depth = stripped.count("{") - stripped.count("}")
            if skip_depth > 0:
                skip_until_close = "brace"
            continue
        if stripped.startswith("`") or re.match(r"^\w+\s*#\s*\(", stripped) or \
                re.match(r"^(localparam|parameter)\b", stripped):
            skip_depth = paren_depth(stripped)
            if skip_depth > 0:
                skip_until_close = "paren"
            statement_open = False
            continue

        # statement boundaries
        continuation = statement_open
        statement_open = not re.search(r"(;|\bbegin|\bend|\bendcase|\belse|:)$", stripped)
        if SKIP_START.match(stripped) or DECLARATION.fullmatch(stripped):
            continue
        if re.match(r"^\w+\s+u_\w+\s*\(", stripped) or re.match(r"^\)\s*\w+\s*\($", stripped):
            skip_depth = paren_depth(stripped)
            if skip_depth > 0:
                skip_until_close = "paren"
            continue
        if re.search(r"\$(display|error|fatal|warning|info)\b|\brst_ni\b", stripped):
            continue

        region = line_region(code)
        if region is None:
            continue
        if continuation and region.kind in ("assignment", "continuation"):
            region = Region("continuation", len(code) - len(code.lstrip()), len(code))
            klass = statement_class or "data"
        elif region.kind in ("if", "case", "casez", "for", "while", "open_condition"):
            klass = "control"
        elif region.kind == "assignment":
            rhs = code[region.start:].strip()
            flag = re.fullmatch(r"1'b[01];", rhs)
            boolean = "?" not in rhs and re.search(r"&&|\|\||==|!=|^!|(?<![<>])[<>](?![<>])", rhs)
            klass = "control" if flag or boolean or control_name(region.lhs) else "data"
        elif region.kind == "return":
            klass = "data"
        else:
            klass = statement_class or "data"
        if not continuation:
            statement_class = klass
        yield number, raw, region, klass


def expand_filelist(path, seen=None):
    seen = set() if seen is None else seen
    files = []
    if path in seen or not os.path.isfile(path):
        return files
    seen.add(path)
    with open(path, encoding="utf-8") as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f" and index + 1 < len(words):
            files += expand_filelist(words[index + 1], seen)
            index += 2
            continue
        if not word.startswith(("+", "-", "//", "#")):
            files.append(word)
        index += 1
    return files


def test_lines(path):
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words and words[0].startswith("random_init="):
                words = words[1:]
            if len(words) >= 4 and words[0] != "known_issue":
                yield words[0], words[1]


def unit_tests(unit):
    """Tests that build the unit, its own folder first, then other unit benches, then the top."""
    own = os.path.join("dv", "unit", unit, "tests.txt")
    lists = [own] if os.path.isfile(own) else []
    lists += sorted(path for path in
                    (os.path.join("dv", "unit", folder, "tests.txt")
                     for folder in sorted(os.listdir(os.path.join("dv", "unit"))))
                    if os.path.isfile(path) and path != own)
    if os.path.isfile(os.path.join("dv", "top", "tests.txt")):
        lists.append(os.path.join("dv", "top", "tests.txt"))
    prefix = os.path.join("rtl", unit) + os.sep
    for path in lists:
        for name, filelist in test_lines(path):
            if any(file.startswith(prefix) for file in expand_filelist(filelist)):
                yield name


def random_source(seed, path):
    """A byte stream fixed by the seed: SHA-256 of the seed and a counter."""
    with open(path, "wb") as handle:
        for counter in range(1 << 15):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile(suffix=".bin") as source:
        random_source(seed, source.name)
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    return result.stdout.splitlines()


def read_table(path):
    header, rows, comments = None, [], []
    if not os.path.isfile(path):
        return header, rows, comments
    with open(path, encoding="utf-8") as handle:
        for line in handle.read().splitlines():
            if line.startswith("#"):
                comments.append(line)
            elif header is None:
                header = line.split("\t")
            elif line.strip():
                rows.append(dict(zip(header, line.split("\t"))))
    return header, rows, comments


def write_table(path, rows, comments):
    with open(path, "w", encoding="utf-8") as handle:
        for comment in comments:
            handle.write(comment + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row.get(column, "")) for column in COLUMNS) + "\n")


def candidates(unit):
    """Every (file, line, text, region, class, targets) of one unit with a fault that applies."""
    folder = os.path.join("rtl", unit)
    found = []
    if not os.path.isdir(folder):
        return found
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        with open(path, encoding="utf-8") as handle:
            text = handle.read()

        # a generated table is left out, because its faults belong to the generator
        if re.match(r"//\s*generated by", text, re.IGNORECASE):
            continue
        targets = logic_targets(text)
        for number, text, region, klass in scan_file(path):
            if any(apply_operator(op, text, region, targets) not in (None, text)
                   for op, _ in OPERATORS):
                found.append((path, number, text, region, klass, targets))
    return found


def pick_operator(rotation, text, region, targets):
    """The operators that change the line, taken in turn by row number."""
    applicable = []
    for name, _ in OPERATORS:
        new = apply_operator(name, text, region, targets, rotation)
        if new is not None and new != text:
            if name == "stuck":
                name = "stuck_1" if rotation % 2 else "stuck_0"
            applicable.append((name, new))
    if not applicable:
        return None, None
    return applicable[rotation % len(applicable)]


def slot_plan(units, total):
    """Units and classes of the new rows: shares as even as the count allows, half control."""
    shares = {unit: total // len(units) for unit in units}
    for unit in units[:total % len(units)]:
        shares[unit] += 1
    plan = []
    for index, unit in enumerate(units):
        for slot in range(shares[unit]):
            plan.append([unit, "control" if (index + slot) % 2 == 0 else "data"])
    control = sum(1 for _, klass in plan if klass == "control")
    for entry in reversed(plan):
        if control == total // 2:
            break
        if control > total // 2 and entry[1] == "control":
            entry[1], control = "data", control - 1
        elif control < total // 2 and entry[1] == "data":
            entry[1], control = "control", control + 1
    return plan


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="", help="text that fixes the random source of shuf")
    parser.add_argument("--rows", type=int, default=ROWS)
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--fill-tests", action="store_true",
                        help="name a test for rows drawn before their unit had one, and stop")
    args = parser.parse_args()

    if args.fill_tests:
        header, rows, comments = read_table(args.table)
        for row in rows:
            if row["test"] == "-":
                tests = list(unit_tests(row["unit"]))
                if tests:
                    row["test"], row["note"] = tests[0], ""
                    print(f"{row['id']} {row['unit']}: {tests[0]}")
        write_table(args.table, rows, comments)
        return 0

    if not args.seed and not args.list:
        parser.error("a draw needs --seed")
    present = [unit for unit in UNITS
               if os.path.isdir(os.path.join("rtl", unit))
               and any(name.endswith(".sv") for name in os.listdir(os.path.join("rtl", unit)))]
    missing = [unit for unit in UNITS if unit not in present]
    pools = {unit: candidates(unit) for unit in present}
    if args.list:
        for unit in present:
            for path, number, text, region, klass, _ in pools[unit]:
                print(f"{unit}\t{klass}\t{path}:{number}\t{text.strip()}")
        return 0

    header, rows, comments = read_table(args.table)
    if header is not None and header != COLUMNS:
        print(f"{args.table}: unexpected columns {header}")
        return 1
    used = {(row["file"], row["old"]) for row in rows}
    first_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    # shuffle each unit's lines of each class, and the unit order
    order = shuffled(present, f"{args.seed} units")
    queues = {}
    for unit in present:
        for klass in ("control", "data"):
            keys = [f"{path}:{number}" for path, number, _, _, line_class, _ in pools[unit]
                    if line_class == klass]
            queues[unit, klass] = shuffled(keys, f"{args.seed} {unit} {klass}") if keys else []
    by_key = {f"{entry[0]}:{entry[1]}": entry for unit in present for entry in pools[unit]}

    new_rows = []
    for index, (unit, klass) in enumerate(slot_plan(order, args.rows)):
        queue = queues[unit, klass] or queues[unit, "data" if klass == "control" else "control"]
        while queue:
            path, number, text, region, line_class, targets = by_key[queue.pop(0)]
            if (path, text.strip()) in used:
                continue
            name, new = pick_operator(first_id + index, text, region, targets)
            if name is None:
                continue
            used.add((path, text.strip()))
            tests = list(unit_tests(unit))
            new_rows.append({
                "id": f"m{first_id + len(new_rows):02d}",
                "unit": unit,
                "file": path,
                "line": number,
                "class": line_class,
                "operator": name,
                "test": tests[0] if tests else "-",
                "status": "drawn",
                "old": text.strip(),
                "new": new.strip(),
                "note": "" if tests else "no unit test listed at the draw",
            })
            break
        else:
            print(f"no line left in {unit} {klass}")

    head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], capture_output=True,
                          text=True).stdout.strip() or "unknown"
    version = subprocess.run(["shuf", "--version"], capture_output=True,
                             text=True).stdout.splitlines()[0]
    if not comments:
        comments = [
            "# Deliberate test bugs. Each row is applied to a copy of the repository by",
            "# dv/mutants/run.py and never to the work tree. Rows are written by",
            "# dv/mutants/draw.py, status and note by run.py --record.",
        ]
    note = f"; no RTL yet in {', '.join(missing)}" if missing else ""
    comments.append(f"# draw m{first_id:02d}-m{first_id + len(new_rows) - 1:02d}: "
                    f"seed '{args.seed}', {version}, HEAD {head} with its work tree{note}")
    write_table(args.table, rows + new_rows, comments)

    control = sum(1 for row in new_rows if row["class"] == "control")
    print(f"{len(new_rows)} rows drawn ({control} control, {len(new_rows) - control} data) "
          f"across {', '.join(present)}")
    if missing:
        print(f"no RTL in {', '.join(missing)}")
    return 0 if len(new_rows) == args.rows else 1


if __name__ == "__main__":
    sys.exit(main())
