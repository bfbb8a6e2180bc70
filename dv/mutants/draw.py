#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table; README.rst gives the rules."""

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

CONDITION = re.compile(r"^(?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?(if|case|casez)\s*\(")
ASSIGNMENT = re.compile(r"^(?:[\w']+(?:::\w+)?\s*:\s*)?(assign\s+)?([\w.]+(?:\s*\[[^\]]*\])*)"
                        r"\s*(?:<=|=)(?!=)\s*(.+);$")
CONTROL_NAME = re.compile(
    r"valid|ready|state|busy|full|empty|count|credit|grant|gnt|req|(^|_)en(_|$)|enable|gate|"
    r"open|hold|stall|start|done|last|first|flush|pop|push|(^|_)we(_|$)|sel|clr|clear|turn|"
    r"room|pending|wait|allow|(^|_)ok(_|$)|fire|take|accept|err|timeout|expire|retry|head|tail|"
    r"ptr|phase|mode|idle|arm|tick|due|free|alloc|overflow|drop|flag|live|hit|miss|irq")
SIZED = re.compile(r"(?<![\w'$.])(\d+)'([sS]?)([dDbBhH])([0-9a-fA-F_]+)(?![\w'])")
BARE = re.compile(r"(?<![\w'$.])(\d+)(?![\w'.])")
FILL = re.compile(r"(?<![\w'$.])'([01])(?![\w'])")


def masked(text):
    """Blank bit selects and cast widths, which no operator may touch."""
    out, depth = list(text), 0
    for index, char in enumerate(text):
        depth += char == "["
        if depth > 0 and char not in "[]":
            out[index] = "\0"
        depth -= char == "]" and depth > 0
    for match in re.finditer(r"[\w$]+'\(", text):
        for index in range(match.start(), match.end() - 2):
            out[index] = "\0"
    return "".join(out)


def token(expr, pattern, before="", after=""):
    view = masked(expr)
    for match in re.finditer(pattern, view):
        prev = view[match.start() - 1] if match.start() else " "
        nxt = view[match.end()] if match.end() < len(view) else " "
        if prev not in before and nxt not in after:
            return match.start(), match.end(), match.group(0)
    return None


def swap(expr, found, table):
    start, end, text = found
    return expr[:start] + table[text] + expr[end:]


def op_eq_ne(expr, kind, stuck_ok, row):
    found = token(expr, r"==|!=", before="=!<>", after="=")
    return found and swap(expr, found, {"==": "!=", "!=": "=="})


def op_and_or(expr, kind, stuck_ok, row):
    found = token(expr, r"&&|\|\|", before="&|", after="&|")
    return found and swap(expr, found, {"&&": "||", "||": "&&"})


def op_invert(expr, kind, stuck_ok, row):
    return f"!({expr})" if kind == "if" else None


def op_add_sub(expr, kind, stuck_ok, row):
    found = token(expr, r"(?<=[\w)\]] )[+-](?= )|(?<=[\w)\]])[+-](?=[\w(])", before="+-",
                  after="+-:=>")
    return found and swap(expr, found, {"+": "-", "-": "+"})


def op_constant(expr, kind, stuck_ok, row):
    view, found = masked(expr), []
    for match in SIZED.finditer(view):
        width, base = int(match.group(1)), match.group(3).lower()
        radix = {"d": 10, "b": 2, "h": 16}[base]
        value = int(match.group(4).replace("_", ""), radix)
        value = value - 1 if value + 1 >= 1 << width else value + 1
        if value >= 0:
            digits = {"d": str(value), "b": format(value, "b"), "h": format(value, "x")}[base]
            found.append((match.start(), match.end(), f"{width}'{match.group(2)}{match.group(3)}{digits}"))
    found += [(match.start(), match.end(), str(int(match.group(1)) + 1))
              for match in BARE.finditer(view) if view[match.end():match.end() + 1] != "'"]
    found += [(match.start(), match.end(), "'0" if match.group(1) == "1" else "'1")
              for match in FILL.finditer(view)]
    if not found:
        return None
    start, end, text = min(found)
    return expr[:start] + text + expr[end:]


def op_compare(expr, kind, stuck_ok, row):
    found = token(expr, r"<=|>=|<|>", before="<>=-", after="<>=")
    return found and swap(expr, found, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})


def op_stuck(expr, kind, stuck_ok, row):
    value = "'1" if row % 2 else "'0"
    if kind != "assignment" or not stuck_ok or expr.strip() == value or \
            not re.search(r"(?<![\w'$])[a-z]\w*", expr):
        return None
    return value


def op_drop_or(expr, kind, stuck_ok, row):
    view, depth, cut, skip = masked(expr), 0, None, 0
    for index, char in enumerate(view):
        depth += (char in "({") - (char in ")}")
        if cut is None:
            left = view[:index].rstrip()
            if depth == 0 and char == "|" and left and (left[-1].isalnum() or left[-1] in "_)]}'"):
                cut, skip = len(left), index + 1 + (view[index + 1:index + 2] == "|")
        elif index >= skip and (depth < 0 or (depth == 0 and char in "|?:,")):
            break
    else:
        index = len(view)
    if cut is None or not expr[skip:index].strip():
        return None
    rest = expr[index:].lstrip()
    return expr[:cut] + (" " + rest if rest else "")


OPERATORS = [("eq_ne", op_eq_ne), ("and_or", op_and_or), ("invert_condition", op_invert),
             ("add_sub", op_add_sub), ("constant_off_by_one", op_constant),
             ("compare_bound", op_compare), ("stuck", op_stuck), ("drop_or_term", op_drop_or)]


def logic_names(text):
    names = set()
    for match in re.finditer(r"\b(?:input|output)?\s*(?:logic|bit)\b([^;()\n]*?)(?:[;,)]|$)", text,
                             re.MULTILINE):
        names.update(re.findall(r"\b[a-z]\w*\b", re.sub(r"\[[^\]]*\]", " ", match.group(1))))
    return names


def candidates(path):
    """(line, text, kind, expression span, class, stuck allowed) of each logic line."""
    text = open(path, encoding="utf-8").read()
    if re.match(r"//\s*generated by", text, re.IGNORECASE):
        return []
    names, found = logic_names(text), []
    for number, raw in enumerate(text.splitlines(), 1):
        code = raw.split("//", 1)[0].rstrip()
        stripped = code.strip()
        if "rst_ni" in stripped or re.search(r"\$\w+|`", stripped):
            continue
        offset = len(code) - len(stripped)
        match = CONDITION.match(stripped)
        if match:
            opening = stripped.index("(", match.start(1))
            depth, close = 0, -1
            for index in range(opening, len(stripped)):
                depth += (stripped[index] == "(") - (stripped[index] == ")")
                if depth == 0:
                    close = index
                    break
            if close > opening + 1:
                found.append((number, raw, match.group(1), offset + opening + 1, offset + close,
                              "control", False))
            continue
        match = ASSIGNMENT.match(stripped)
        if match and not stripped.startswith(("logic ", "localparam ", "parameter ")):
            target, expr = match.group(2), match.group(3)
            boolean = "?" not in expr and re.search(r"&&|\|\||==|!=|^!|(?<![<>])[<>](?![<>=])", expr)
            control = re.fullmatch(r"1'b[01]", expr) or boolean or CONTROL_NAME.search(target)
            base = re.match(r"\w+", target).group(0)
            found.append((number, raw, "assignment", offset + match.start(3), offset + match.end(3),
                          "control" if control else "data", base in names and "." not in target))
    return found


def mutate(entry, row):
    """Operators that change the line, taken in turn by row number."""
    number, raw, kind, start, end, _, stuck_ok = entry
    applicable = []
    for name, function in OPERATORS:
        new = function(raw[start:end], kind, stuck_ok, row)
        if new and new != raw[start:end]:
            name = f"stuck_{row % 2}" if name == "stuck" else name
            applicable.append((name, raw[:start] + new + raw[end:]))
    return applicable[row % len(applicable)] if applicable else (None, None)


def expand_filelist(path, seen):
    if path in seen or not os.path.isfile(path):
        return []
    seen.add(path)
    words, files = open(path, encoding="utf-8").read().split(), []
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            files += expand_filelist(words[index + 1], seen)
        elif not word.startswith(("+", "-", "//", "#")) and (index == 0 or words[index - 1] != "-f"):
            files.append(word)
    return files


def unit_tests(unit):
    """Tests that build the unit: its own list first, then other unit benches, then the top."""
    own = os.path.join("dv", "unit", unit, "tests.txt")
    others = sorted(os.path.join("dv", "unit", folder, "tests.txt")
                    for folder in os.listdir(os.path.join("dv", "unit")))
    lists = [own] + [path for path in others if path != own] + [os.path.join("dv", "top", "tests.txt")]
    for path in filter(os.path.isfile, lists):
        for line in open(path, encoding="utf-8"):
            words = line.split("#", 1)[0].split()
            words = words[1:] if words and words[0].startswith("random_init=") else words
            if len(words) >= 4 and words[0] != "known_issue" and any(
                    file.startswith(f"rtl/{unit}/") for file in expand_filelist(words[1], set())):
                yield words[0]


def shuffled(items, seed):
    """shuf with a byte stream fixed by the seed: SHA-256 of the seed and a counter."""
    with tempfile.NamedTemporaryFile(suffix=".bin") as source:
        for counter in range(1 << 15):
            source.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], check=True,
                                input="\n".join(items) + "\n", capture_output=True, text=True)
    return result.stdout.splitlines()


def slot_plan(units, total):
    """Units and classes of the new rows: shares as even as the count allows, half control."""
    plan = []
    for index, unit in enumerate(units):
        share = total // len(units) + (index < total % len(units))
        plan += [[unit, "control" if (index + slot) % 2 == 0 else "data"] for slot in range(share)]
    control = sum(klass == "control" for _, klass in plan)
    for entry in reversed(plan):
        if control > total // 2 and entry[1] == "control":
            entry[1], control = "data", control - 1
        elif control < total // 2 and entry[1] == "data":
            entry[1], control = "control", control + 1
    return plan


def read_table(path):
    header, rows, comments = None, [], []
    if not os.path.isfile(path):
        return header, rows, comments
    for line in open(path, encoding="utf-8").read().splitlines():
        if line.startswith("#"):
            comments.append(line)
        elif header is None:
            header = line.split("\t")
        elif line.strip():
            rows.append(dict(zip(header, line.split("\t"))))
    return header, rows, comments


def write_table(path, rows, comments):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("".join(line + "\n" for line in comments))
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row.get(column, "")) for column in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", required=True, help="text that fixes the random source of shuf")
    parser.add_argument("--rows", type=int, default=ROWS)
    args = parser.parse_args()

    header, rows, comments = read_table(args.table)
    if header != COLUMNS:
        print(f"{args.table}: unexpected columns {header}")
        return 1
    used = {(row["file"], row["old"]) for row in rows}
    first_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    # each unit's lines of each class in shuffled order, and the units too
    pools = {}
    for unit in UNITS:
        folder = os.path.join("rtl", unit)
        for name in sorted(os.listdir(folder)) if os.path.isdir(folder) else []:
            if name.endswith(".sv"):
                for entry in candidates(os.path.join(folder, name)):
                    if mutate(entry, 0)[0]:
                        pools.setdefault(unit, {})[f"{folder}/{name}:{entry[0]}"] = entry
    present = [unit for unit in UNITS if unit in pools]
    queues = {(unit, klass): shuffled([key for key, entry in pools[unit].items()
                                       if entry[5] == klass], f"{args.seed} {unit} {klass}")
              for unit in present for klass in ("control", "data")}

    new_rows = []
    for index, (unit, klass) in enumerate(slot_plan(shuffled(present, f"{args.seed} units"),
                                                    args.rows)):
        queue = queues[unit, klass] or queues[unit, "data" if klass == "control" else "control"]
        while queue:
            key = queue.pop(0)
            if not key:
                continue
            path, entry = key.rsplit(":", 1)[0], pools[unit][key]
            name, new = mutate(entry, first_id + index)
            if name is None or (path, entry[1].strip()) in used:
                continue
            used.add((path, entry[1].strip()))
            test = next(unit_tests(unit), "-")
            new_rows.append({"id": f"m{first_id + len(new_rows):02d}", "unit": unit, "file": path,
                             "line": entry[0], "class": entry[5], "operator": name, "test": test,
                             "status": "drawn", "old": entry[1].strip(), "new": new.strip(),
                             "note": "" if test != "-" else "no unit test listed at the draw"})
            break
        else:
            print(f"no line left in {unit} {klass}")

    head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], capture_output=True,
                          text=True).stdout.strip() or "unknown"
    version = subprocess.run(["shuf", "--version"], capture_output=True,
                             text=True).stdout.splitlines()[0]
    comments.append(f"# draw m{first_id:02d}-m{first_id + len(new_rows) - 1:02d}: "
                    f"seed '{args.seed}', {version}, HEAD {head} with its work tree")
    write_table(args.table, rows + new_rows, comments)
    print(f"{len(new_rows)} rows drawn across {', '.join(present)}")
    return 0 if len(new_rows) == args.rows else 1


if __name__ == "__main__":
    sys.exit(main())
