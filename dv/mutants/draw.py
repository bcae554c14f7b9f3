#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from suite import rows  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
UNITS = ["ingress", "tracker", "filter", "engine", "snoop", "atomic", "data", "mem", "io", "err", "regs", "split"]
WANTED = {"control": 15, "data": 15}
SEED_TEXT = "eranthis"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
HEADER = "# Deliberate test bugs. Each row is applied to a copy of rtl/ by run.py, never to the product."

# Passing top-level test with the widest traffic, for files that no unit testbench compiles
TOP_FALLBACK = ("poison", "payload", "1")

# The split units exist only in the two-slice top, so their fallback runs that build.
UNIT_FALLBACK = {"split": ("x2_apb_slices", "payload_x2", "1")}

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
    quoted = False
    for index in range(len(line) - 1):
        quoted ^= line[index] == '"'
        if not quoted and line[index:index + 2] == "//":
            return line[:index]
    return line


def logic_lines(path):
    """(number, code) of each line of logic: no comment, declaration, header, parameter list or bare block."""
    in_comment = in_header = in_params = False
    for number, line in enumerate(open(os.path.join(ROOT, path)).read().split("\n"), start=1):
        stripped = line.strip()
        if in_comment or stripped.startswith("/*"):
            in_comment = "*/" not in stripped if stripped.startswith("/*") and not in_comment else \
                in_comment and "*/" not in stripped
            continue
        code = code_of(stripped).strip()
        if not code:
            continue
        in_header = in_header or re.match(r"^module\b", code) is not None
        if in_header:
            in_header = not re.match(r"^\);", code)
            continue
        if PARAM_OPEN.match(code) or in_params:
            in_params = not (in_params and PORTS_OPEN.match(code))
            continue
        if not (DECLARATION.match(code) or STRUCTURE.match(code) or BLOCK_ONLY.match(code) or "/*" in code):
            yield number, code


# OPERATORS
def depth_map(code):
    """Nesting depth of (), [] and {} before each character, and the bracket depth alone."""
    depth, bracket, depths, brackets = 0, 0, [], []
    for char in code:
        depth -= char in ")]}"
        bracket -= char == "]"
        depths.append(depth)
        brackets.append(bracket)
        depth += char in "([{"
        bracket += char == "["
    return depths, brackets


def matching_paren(code, start):
    depth = 0
    for index in range(start, len(code)):
        depth += (code[index] == "(") - (code[index] == ")")
        if code[index] == ")" and depth == 0:
            return index
    return -1


def ternary_swap(code):
    """Swap the arms of a single top-level ? : on the right side of an assignment."""
    match = re.search(r"(?<![<>=!])(<=|=)(?!=)", code) if code.endswith(";") else None
    if not match:
        return None
    body = code[match.end():-1]
    depths, _ = depth_map(body)
    questions = [i for i, c in enumerate(body) if c == "?" and depths[i] == 0]
    colons = [i for i, c in enumerate(body) if c == ":" and depths[i] == 0]
    if len(questions) != 1 or len(colons) != 1 or colons[0] < questions[0]:
        return None
    first, second = body[questions[0] + 1:colons[0]].strip(), body[colons[0] + 1:].strip()
    if not first or not second:
        return None
    return code[:match.end()] + f"{body[:questions[0]].rstrip()} ? {second} : {first};"


def candidates(code):
    """Every (operator, new text) that applies to a line of code."""
    depths, brackets = depth_map(code)
    every = lambda i: True  # noqa: E731
    rules = [
        (r"(?<![=!<>])==(?!=)", "== to !=", lambda m: "!=", every),
        (r"!=(?!=)", "!= to ==", lambda m: "==", every),
        (r"&&", "&& to ||", lambda m: "||", every),
        (r"\|\|", "|| to &&", lambda m: "&&", every),
        (r"(?<![<])<(?![<=])", "< to <=", lambda m: "<=", every),
        (r"(?<![<])<=", "<= to <", lambda m: "<", lambda i: depths[i] > 0),
        (r"(?<![-=>])>(?![>=])", "> to >=", lambda m: ">=", every),
        (r"(?<![>])>=", ">= to >", lambda m: ">", every),
        (r"(?<![+])\+(?![+:=])", "+ to -", lambda m: "-", lambda i: brackets[i] == 0),
        (r"(?<![-])-(?![-:>=])", "- to +", lambda m: "+",
         lambda i: brackets[i] == 0 and re.search(r"[\w)\]]\s*$", code[:i]) is not None),
        (r"!(?!=)", "drop !", lambda m: "", every),
        (r"1'b1", "1'b1 to 1'b0", lambda m: "1'b0", every),
        (r"1'b0", "1'b0 to 1'b1", lambda m: "1'b1", every),
        (r"\[(\d+)\]", "index off by one",
         lambda m: f"[{int(m.group(1)) + 1}]" if m.group(1) == "0" else f"[{int(m.group(1)) - 1}]", every),
    ]
    found = [(name, code[:m.start()] + new(m) + code[m.end():])
             for pattern, name, new, keep in rules for m in re.finditer(pattern, code) if keep(m.start())]
    for match in re.finditer(r"\bif\s*\(", code):
        close_at = matching_paren(code, match.end() - 1)
        if close_at > match.end() - 1:
            found.append(("add ! to condition",
                          code[:match.end()] + f"!({code[match.end():close_at]})" + code[close_at:]))
    swapped = ternary_swap(code)
    return found + ([("swap ? : arms", swapped)] if swapped else [])


# CLASSES
def target_name(code):
    """Name written by the line: a port, the left side of an assignment, or None."""
    match = re.match(r"^\.(\w+)\s*\(", code) or \
        re.match(r"^(?:assign\s+)?([\w.\[\]:+\-' ]+?)\s*(?<![<>=!])(<=|=)(?!=)", code)
    return match.group(1) if match else None


def right_side(code):
    match = re.match(r"^\.\w+\s*\((.*)\)\s*,?$", code)
    if match:
        return match.group(1).strip()
    match = re.search(r"(?<![<>=!])(<=|=)(?!=)", code)
    return code[match.end():].strip().rstrip(";").strip() if match else ""


def classify(code):
    """Control for conditions, handshakes, state, counters and flags; data for payload and wide muxes."""
    name = target_name(code)
    if re.search(r"\b(if|case|casez|unique|priority)\b", code) or code.startswith("default") or name is None:
        return "control"
    last = re.sub(r"\[.*?\]", "", name).split(".")[-1].strip()
    words = [word for word in last.lower().split("_") if word not in ("q", "d", "next", "r", "")]
    if words and (words[-1] in CONTROL_WORDS or words[-1].endswith(("valid", "ready"))):
        return "control"
    value = right_side(code)
    while value.startswith("(") and matching_paren(value, 0) == len(value) - 1:
        value = value[1:-1].strip()
    if re.match(re.escape(re.sub(r"\s+", "", name)) + r"\s*[-+]", re.sub(r"\s+", "", value)):
        return "control"
    depths, _ = depth_map(value)
    top_level = "".join(char if depths[i] == 0 else " " for i, char in enumerate(value))
    if "?" in top_level:
        return "control" if re.search(r"&&|\|\||==|!=|1'b[01]", value[top_level.index("?") + 1:]) else "data"
    return "control" if re.fullmatch(r"1'b[01]", value) or value.startswith("!") or BOOLEAN.search(top_level) \
        else "data"


# TESTS
def test_map():
    """Test for each unit file: the testbench named after it, else the one with the fewest files that
    compiles it, else the top-level fallback of its unit."""
    seeds = {}
    for fields in rows("dv/tests/unit_tests.txt"):
        seeds.setdefault(fields[0], fields[1])
    benches = {}
    for bench in sorted(os.listdir(os.path.join(ROOT, "dv/unit"))):
        listing = os.path.join(ROOT, "dv/unit", bench, "files.f")
        if os.path.isfile(listing):
            own = [line.strip() for line in open(listing)
                   if line.strip().startswith("rtl/") and not line.strip().startswith("rtl/common/")]
            for path in own:
                named = os.path.basename(path) == f"eh_{bench}.sv"
                rank = (not named, len(own))
                if path not in benches or rank < benches[path][1]:
                    benches[path] = (bench, rank)
    listed = [tuple(fields[:3]) for fields in rows("dv/tests/top_tests.txt")]
    for test in [TOP_FALLBACK] + list(UNIT_FALLBACK.values()):
        if test not in listed:
            sys.exit(f"top-level test {' '.join(test)} is not in dv/tests/top_tests.txt")

    def test_of(path):
        if path in benches:
            return f"unit:{benches[path][0]}:{seeds.get(benches[path][0], '1')}"
        test, config, seed = UNIT_FALLBACK.get(path.split("/")[1], TOP_FALLBACK)
        return f"top:{config}:{test}:{seed}"
    return test_of


# TABLE
def read_table():
    table, dropped = [], []
    path = os.path.join(ROOT, TABLE)
    for line in open(path).read().split("\n") if os.path.exists(path) else []:
        if line.startswith("# dropped"):
            dropped.append(line)
        elif line and not line.startswith(("#", "id\t")):
            table.append(dict(zip(COLUMNS, line.split("\t"))))
    return table, dropped


def drop(identifier, reason):
    """Take a row out of the table, keeping its id and line as a comment so that no draw reuses them."""
    path = os.path.join(ROOT, TABLE)
    lines = open(path).read().split("\n")
    found = [dict(zip(COLUMNS, line.split("\t"))) for line in lines if line.split("\t", 1)[0] == identifier]
    if not found:
        sys.exit(f"no row {identifier} in {TABLE}")
    kept = [line for line in lines if line.split("\t", 1)[0] != identifier]
    while kept and not kept[-1]:
        kept.pop()
    kept.append("\t".join(["# dropped", identifier, found[0]["file"], found[0]["old"], reason]))
    with open(path, "w") as handle:
        handle.write("\n".join(kept) + "\n")
    print(f"{identifier} dropped: {reason}")


def shuffled(keys):
    """The keys in the order of shuf with a fixed random source."""
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "random-source")
        with open(source, "wb") as handle:
            for block in range(1 << 15):
                handle.write(hashlib.sha256(f"{SEED_TEXT}:{block}".encode()).digest())
        result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def pick(choices, path, number):
    digest = hashlib.sha256(f"{SEED_TEXT}:{path}:{number}".encode()).hexdigest()
    return choices[int(digest, 16) % len(choices)]


def added_lines(revision):
    """(file, line number) of every RTL line added or changed since the revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl/"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    fresh, path = set(), None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        match = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if match and path:
            first, count = int(match.group(1)), int(match.group(2) or "1")
            fresh |= {(path, number) for number in range(first, first + count)}
    return fresh


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="store_true", help="print every candidate line and its class")
    parser.add_argument("--dry-run", action="store_true", help="print the new rows without writing")
    parser.add_argument("--drop", nargs=2, metavar=("ID", "REASON"),
                        help="take out a row whose line is gone or whose copy does not build")
    parser.add_argument("--since", metavar="REV", help="draw only from lines added or changed since REV")
    parser.add_argument("--files", help="comma-separated RTL files: draw only from these")
    parser.add_argument("--rows", type=int, default=0, help="with --since or --files: how many rows to add")
    parser.add_argument("--fill", action="store_true",
                        help="with --rows: when the lines hold too few of one class, draw the rest from the other")
    args = parser.parse_args()
    if args.drop:
        drop(*args.drop)
        return 0

    pool = {}
    for unit in UNITS:
        folder = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(folder)) if os.path.isdir(folder) else []:
            if name.endswith(".sv") and not name.endswith(("_pkg.sv", "_if.sv")) and not name.startswith("eh_sram"):
                path = f"rtl/{unit}/{name}"
                for number, code in logic_lines(path):
                    if candidates(code):
                        pool[f"{path}:{number}"] = (unit, path, number, code, candidates(code))
    if args.since:
        fresh = added_lines(args.since)
        pool = {key: value for key, value in pool.items() if (value[1], value[2]) in fresh}
    if args.files:
        chosen = args.files.split(",")
        unknown = sorted(set(chosen) - {value[1] for value in pool.values()})
        if unknown:
            sys.exit(f"no candidate lines in {' '.join(unknown)}")
        pool = {key: value for key, value in pool.items() if value[1] in chosen}
    if args.list:
        for key, (unit, path, number, code, choices) in pool.items():
            print(f"{classify(code):8} {key:45} {code}")
        print(f"{len(pool)} lines")
        return 0

    table, dropped = read_table()
    used = {(row["file"], row["old"]) for row in table}
    used |= {tuple(line.split("\t")[2:4]) for line in dropped if len(line.split("\t")) >= 4}
    ids = [int(row["id"].lstrip("m")) for row in table]
    ids += [int(m.group(1)) for m in (re.search(r"m(\d+)", line) for line in dropped) if m]
    next_id = max(ids, default=0) + 1
    have = {kind: sum(row["class"] == kind for row in table) for kind in WANTED}
    wanted = dict(WANTED)
    if args.since or args.files:
        wanted = {"control": have["control"] + (args.rows + 1) // 2, "data": have["data"] + args.rows // 2}
    if args.fill:
        lines = {(value[1], value[3]) for value in pool.values()} - used
        free = {kind: sum(classify(code) == kind for _, code in lines) for kind in WANTED}
        short = {kind: max(0, wanted[kind] - have[kind] - free[kind]) for kind in WANTED}
        for kind, other in (("control", "data"), ("data", "control")):
            if short[kind]:
                wanted[kind] -= short[kind]
                wanted[other] += short[kind]
                print(f"{free[kind]} free {kind} line(s), so {short[kind]} {other} row(s) drawn in their place",
                      file=sys.stderr)
    test_of = test_map()

    added = []
    for key in shuffled(sorted(pool, key=lambda k: (k.split(":")[0], int(k.split(":")[1])))):
        if all(have[kind] >= wanted[kind] for kind in wanted):
            break
        unit, path, number, code, choices = pool[key]
        kind = classify(code)
        if have[kind] >= wanted[kind] or (path, code) in used:
            continue
        added.append({"id": f"m{next_id:02d}", "unit": unit, "file": path, "line": str(number), "class": kind,
                      "old": code, "new": pick(choices, path, number)[1], "test": test_of(path)})
        used.add((path, code))
        have[kind] += 1
        next_id += 1

    if any(have[kind] < wanted[kind] for kind in wanted):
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
