#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = "dv/mutants/mutants.tsv"
UNITS = ["ingress", "tracker", "filter", "engine", "snoop", "data", "mem", "io", "err", "regs"]
WANTED = {"control": 15, "data": 15}
SEED_TEXT = "eranthis"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
HEADER = "# Deliberate test bugs. Each row is applied to a copy of rtl/ by run.py, never to the product."

# Passing top-level test with the widest traffic, for files that no unit testbench compiles
TOP_FALLBACK = ("poison", "payload", "1")

# SOURCE LINES
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|input|output|inout|parameter|localparam|typedef|genvar|"
    r"import|export|module|endmodule|package|endpackage|interface|endinterface|function|endfunction|"
    r"task|endtask|struct|enum|union|automatic|static|const|var|`)\b|^\w+_[te]\s+\w")
STRUCTURE = re.compile(
    r"^(always_ff|always_comb|always_latch|always|initial|final|generate|endgenerate|for|foreach|"
    r"while|repeat)\b|^for\s*\(")
BLOCK_ONLY = re.compile(
    r"^(end|begin|endcase|else|fork|join)?(\s*(end|begin|else|endcase))*\s*(:\s*\w+)?\s*$")
PARAM_OPEN = re.compile(r"^\w+\s*#\s*\($")
PORTS_OPEN = re.compile(r"^\)\s*\w+\s*(\[[^\]]*\])?\s*\($")

CONTROL_WORDS = set("""
valid ready vld rdy state credit credits count cnt busy full empty fire grant gnt pop push en enable
flag pending ptr done last ack stall kill owed reserved room sel pick ok hit miss wait waiting alloc
free open close closed init fence fenced timeout retry match need lock take taken issue start win req
conflict block hold held outstanding inflight left remain decided outcome irq interrupt event clear
sent write read any park parked proceed cancel slots older upper watch internal released load post
todo error err ce ue scrub active running armed expired
""".split())
BOOLEAN = re.compile(r"&&|\|\||==|!=|(?<![<])<(?![<])|(?<![->])>(?![>])")

def code_of(line):
    """Text of the line before any // comment."""
    depth_string = False
    for index in range(len(line) - 1):
        if line[index] == '"':
            depth_string = not depth_string
        if not depth_string and line[index:index + 2] == "//":
            return line[:index]
    return line


def unit_files():
    files = []
    for unit in UNITS:
        folder = os.path.join(ROOT, "rtl", unit)
        if not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv") or name.endswith("_if.sv"):
                continue
            if name.startswith("eh_sram"):
                continue
            files.append((unit, f"rtl/{unit}/{name}"))
    return files


def logic_lines(path):
    """Yield (number, text) for each line of logic in a file."""
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.read().split("\n")
    in_comment = False
    in_header = False
    in_params = False
    for number, line in enumerate(text, start=1):
        stripped = line.strip()
        if in_comment:
            if "*/" in stripped:
                in_comment = False
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        code = code_of(stripped).strip()
        if not code:
            continue
        if re.match(r"^module\b", code):
            in_header = True
        if in_header:
            if re.match(r"^\);", code):
                in_header = False
            continue
        if PARAM_OPEN.match(code):
            in_params = True
            continue
        if in_params:
            if PORTS_OPEN.match(code):
                in_params = False
            continue
        if DECLARATION.match(code) or STRUCTURE.match(code) or BLOCK_ONLY.match(code):
            continue
        if "/*" in code:
            continue
        yield number, code


# OPERATORS
def depth_map(code):
    """Nesting depth of (), [] and {} before each character, and the bracket depth alone."""
    depth, bracket, depths, brackets = 0, 0, [], []
    for char in code:
        if char in ")]}":
            depth -= 1
            if char == "]":
                bracket -= 1
        depths.append(depth)
        brackets.append(bracket)
        if char in "([{":
            depth += 1
            if char == "[":
                bracket += 1
    return depths, brackets


def matching_paren(code, start):
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def ternary_swap(code):
    """Swap the arms of a single top-level ? : on the right side of an assignment."""
    if not code.endswith(";"):
        return None
    match = re.search(r"(?<![<>=!])(<=|=)(?!=)", code)
    if not match:
        return None
    start = match.end()
    body = code[start:-1]
    depths, _ = depth_map(body)
    questions = [i for i, c in enumerate(body) if c == "?" and depths[i] == 0]
    colons = [i for i, c in enumerate(body) if c == ":" and depths[i] == 0]
    if len(questions) != 1 or len(colons) != 1 or colons[0] < questions[0]:
        return None
    question, colon = questions[0], colons[0]
    condition = body[:question].rstrip()
    first = body[question + 1:colon].strip()
    second = body[colon + 1:].strip()
    if not first or not second:
        return None
    return code[:start] + f"{condition} ? {second} : {first};"


def candidates(code):
    """Every (operator, new text) that applies to a line of code."""
    found = []
    depths, brackets = depth_map(code)

    def each(pattern, name, replacement, keep=lambda i: True):
        for match in re.finditer(pattern, code):
            if keep(match.start()):
                new = code[:match.start()] + replacement(match) + code[match.end():]
                found.append((name, new))

    each(r"(?<![=!<>])==(?!=)", "== to !=", lambda m: "!=")
    each(r"!=(?!=)", "!= to ==", lambda m: "==")
    each(r"&&", "&& to ||", lambda m: "||")
    each(r"\|\|", "|| to &&", lambda m: "&&")
    each(r"(?<![<])<(?![<=])", "< to <=", lambda m: "<=")
    each(r"(?<![<])<=", "<= to <", lambda m: "<", keep=lambda i: depths[i] > 0)
    each(r"(?<![-=>])>(?![>=])", "> to >=", lambda m: ">=")
    each(r"(?<![>])>=", ">= to >", lambda m: ">")
    each(r"(?<![+])\+(?![+:=])", "+ to -", lambda m: "-", keep=lambda i: brackets[i] == 0)
    each(r"(?<![-])-(?![-:>=])", "- to +", lambda m: "+",
         keep=lambda i: brackets[i] == 0 and re.search(r"[\w)\]]\s*$", code[:i]) is not None)
    each(r"!(?!=)", "drop !", lambda m: "")
    each(r"1'b1", "1'b1 to 1'b0", lambda m: "1'b0")
    each(r"1'b0", "1'b0 to 1'b1", lambda m: "1'b1")
    each(r"\[(\d+)\]", "index off by one",
         lambda m: f"[{int(m.group(1)) + 1}]" if m.group(1) == "0" else f"[{int(m.group(1)) - 1}]")
    for match in re.finditer(r"\bif\s*\(", code):
        open_at = match.end() - 1
        close_at = matching_paren(code, open_at)
        if close_at > open_at:
            condition = code[open_at + 1:close_at]
            new = code[:open_at + 1] + f"!({condition})" + code[close_at:]
            found.append(("add ! to condition", new))
    swapped = ternary_swap(code)
    if swapped:
        found.append(("swap ? : arms", swapped))
    return found


# CLASSES
def target_name(code):
    """Name written by the line: a port, the left side of an assignment, or None."""
    match = re.match(r"^\.(\w+)\s*\(", code)
    if match:
        return match.group(1)
    match = re.match(r"^(?:assign\s+)?([\w.\[\]:+\-' ]+?)\s*(?<![<>=!])(<=|=)(?!=)", code)
    if match:
        return match.group(1)
    return None


def right_side(code):
    match = re.match(r"^\.\w+\s*\((.*)\)\s*,?$", code)
    if match:
        return match.group(1).strip()
    match = re.search(r"(?<![<>=!])(<=|=)(?!=)", code)
    return code[match.end():].strip().rstrip(";").strip() if match else ""


def classify(code):
    """Control for conditions, handshakes, state, counters and flags; data for payload and wide muxes."""
    if re.search(r"\b(if|case|casez|unique|priority)\b", code) or code.startswith("default"):
        return "control"
    name = target_name(code)
    if name is None:
        return "control"
    last = re.sub(r"\[.*?\]", "", name).split(".")[-1].strip()
    words = [word for word in last.lower().split("_") if word not in ("q", "d", "next", "r", "")]
    if words and (words[-1] in CONTROL_WORDS or words[-1].endswith(("valid", "ready"))):
        return "control"
    value = right_side(code)
    while value.startswith("(") and matching_paren(value, 0) == len(value) - 1:
        value = value[1:-1].strip()
    target = re.sub(r"\s+", "", name)
    if re.match(re.escape(target) + r"\s*[-+]", re.sub(r"\s+", "", value)):
        return "control"
    depths, _ = depth_map(value)
    top_level = "".join(char if depths[i] == 0 else " " for i, char in enumerate(value))
    if "?" in top_level:
        arms = value[top_level.index("?") + 1:]
        return "control" if re.search(r"&&|\|\||==|!=|1'b[01]", arms) else "data"
    if re.fullmatch(r"1'b[01]", value) or value.startswith("!") or BOOLEAN.search(top_level):
        return "control"
    return "data"


# TESTS
def rows_of(path):
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                yield line.split()


def test_map():
    """Test for each unit file: its own testbench where one compiles it, else the top-level test."""
    seeds = {}
    for fields in rows_of("dv/tests/unit_tests.txt"):
        seeds.setdefault(fields[0], fields[1])
    benches = {}
    unit_root = os.path.join(ROOT, "dv/unit")
    for bench in sorted(os.listdir(unit_root)):
        listing = os.path.join(unit_root, bench, "files.f")
        if not os.path.isfile(listing):
            continue
        with open(listing) as handle:
            listed = [line.strip() for line in handle if line.strip().startswith("rtl/")]
        own = [path for path in listed if not path.startswith("rtl/common/")]
        for path in own:
            best = benches.get(path)
            if best is None or len(own) < best[1]:
                benches[path] = (bench, len(own))
    top_rows = [tuple(fields[:3]) for fields in rows_of("dv/tests/top_tests.txt")]
    if TOP_FALLBACK not in top_rows:
        sys.exit(f"top-level test {' '.join(TOP_FALLBACK)} is not in dv/tests/top_tests.txt")
    tests = {}
    for path, (bench, _) in benches.items():
        tests[path] = f"unit:{bench}:{seeds.get(bench, '1')}"
    fallback = f"top:{TOP_FALLBACK[1]}:{TOP_FALLBACK[0]}:{TOP_FALLBACK[2]}"
    return lambda path: tests.get(path, fallback)


# TABLE
def read_table():
    rows, dropped = [], []
    path = os.path.join(ROOT, TABLE)
    if not os.path.exists(path):
        return rows, dropped
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("# dropped"):
                dropped.append(line)
                continue
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows, dropped


def drop(identifier, reason):
    """Take a row out of the table, keeping its id and line as a comment so that no draw reuses them."""
    path = os.path.join(ROOT, TABLE)
    with open(path) as handle:
        lines = handle.read().split("\n")
    kept, found = [], None
    for line in lines:
        if line.split("\t", 1)[0] == identifier:
            found = dict(zip(COLUMNS, line.split("\t")))
            continue
        kept.append(line)
    if found is None:
        sys.exit(f"no row {identifier} in {TABLE}")
    while kept and not kept[-1]:
        kept.pop()
    kept.append("\t".join(["# dropped", identifier, found["file"], found["old"], reason]))
    with open(path, "w") as handle:
        handle.write("\n".join(kept) + "\n")
    print(f"{identifier} dropped: {reason}")


def random_source(folder):
    path = os.path.join(folder, "random-source")
    with open(path, "wb") as handle:
        for block in range(1 << 15):
            handle.write(hashlib.sha256(f"{SEED_TEXT}:{block}".encode()).digest())
    return path


def shuffled(keys):
    with tempfile.TemporaryDirectory() as folder:
        source = random_source(folder)
        result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def pick(choices, path, number):
    digest = hashlib.sha256(f"{SEED_TEXT}:{path}:{number}".encode()).hexdigest()
    return choices[int(digest, 16) % len(choices)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="store_true", help="print every candidate line and its class")
    parser.add_argument("--dry-run", action="store_true", help="print the new rows without writing")
    parser.add_argument("--drop", nargs=2, metavar=("ID", "REASON"),
                        help="take out a row whose line is gone or whose copy does not build")
    args = parser.parse_args()
    if args.drop:
        drop(*args.drop)
        return 0

    pool = {}
    for unit, path in unit_files():
        for number, code in logic_lines(path):
            choices = candidates(code)
            if choices:
                pool[f"{path}:{number}"] = (unit, path, number, code, choices)

    if args.list:
        for key, (unit, path, number, code, choices) in pool.items():
            print(f"{classify(code):8} {key:45} {code}")
        print(f"{len(pool)} lines")
        return 0

    rows, dropped = read_table()
    used = {(row["file"], row["old"]) for row in rows}
    for line in dropped:
        fields = line.split("\t")
        if len(fields) >= 4:
            used.add((fields[2], fields[3]))
    ids = [int(row["id"].lstrip("m")) for row in rows]
    ids += [int(re.search(r"m(\d+)", line).group(1)) for line in dropped if re.search(r"m(\d+)", line)]
    next_id = max(ids, default=0) + 1
    have = {kind: sum(1 for row in rows if row["class"] == kind) for kind in WANTED}
    test_of = test_map()

    added = []
    for key in shuffled(sorted(pool, key=lambda k: (k.split(":")[0], int(k.split(":")[1])))):
        if all(have[kind] >= WANTED[kind] for kind in WANTED):
            break
        unit, path, number, code, choices = pool[key]
        kind = classify(code)
        if have[kind] >= WANTED[kind] or (path, code) in used:
            continue
        _, new = pick(choices, path, number)
        row = {"id": f"m{next_id:02d}", "unit": unit, "file": path, "line": str(number), "class": kind,
               "old": code, "new": new, "test": test_of(path)}
        added.append(row)
        used.add((path, code))
        have[kind] += 1
        next_id += 1

    if any(have[kind] < WANTED[kind] for kind in WANTED):
        print(f"not enough lines: {have}", file=sys.stderr)
        return 1
    lines = ["\t".join(row[column] for column in COLUMNS) for row in added]
    if args.dry_run or not added:
        print("\n".join(lines) if lines else "table is full, nothing drawn")
        return 0
    path = os.path.join(ROOT, TABLE)
    if not os.path.exists(path):
        with open(path, "w") as handle:
            handle.write(HEADER + "\n" + "\t".join(COLUMNS) + "\n")
    with open(path, "a") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(added)} rows added to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
