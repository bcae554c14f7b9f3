#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.environ.get("BUILD", "build")
OUT = os.path.join(ROOT, BUILD, "coverage")
JOBS = int(os.environ.get("JOBS", os.cpu_count() or 2))
BUILD_LIMIT_S = int(os.environ.get("COVERAGE_BUILD_LIMIT_S", "900"))
RUN_LIMIT_S = int(os.environ.get("COVERAGE_RUN_LIMIT_S", "600"))
TARGET_PERCENT = 90.0
EXCLUSIONS = os.path.join(ROOT, "dv/coverage/exclusions.txt")

VERILATOR = [
    "verilator", "--cc", "--exe", "--main", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # Unrolled loops of the testbench models inline a function call per pass, and tb_tracker_table
    # grew past 500 MB of C++ without this limit
    "--unroll-count", "4",
    "dv/coverage/coverage.vlt",
]

# Arms of if, case and ?:, as Verilator names them
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


# SUITE
def rows(path):
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                yield line.split()


def read_list(path):
    files = []
    for fields in rows(path):
        files.extend(fields)
    return files


def builds():
    result = {}
    for cfg, defines in (("payload", []), ("datahandling", ["+define+EH_BUILD_DH"])):
        files = read_list(f"rtl/eh_{cfg}.f") + read_list("dv/sva/top.f") + read_list(f"dv/tb/files_{cfg}.f")
        result[f"top-{cfg}"] = ("tb_eh", files, defines)
    for fields in rows("dv/tests/unit_tests.txt"):
        unit = fields[0]
        result[f"unit-{unit}"] = (f"tb_{unit}", read_list(f"dv/unit/{unit}/files.f"), [])
    return result


def runs():
    result = []
    for fields in rows("dv/tests/unit_tests.txt"):
        unit, seed = fields[0], fields[1]
        result.append((f"unit:{unit}:{seed}", f"unit-{unit}", seed, [], None))
    for fields in rows("dv/tests/top_tests.txt"):
        test, cfg, seed = fields[0], fields[1], fields[2]
        extra = fields[3:]
        args = [f"+test={test}"]
        name = f"top:{cfg}:{test}:{seed}"
        for field in extra:
            if field == "START=random":
                # Verilator randomizes every variable, the testbench included
                args.append("+verilator+rand+reset+2")
                name += ":start=random"
            elif field.startswith("START="):
                name += ":" + field.lower()
            else:
                args.append(field)
        result.append((name, f"top-{cfg}", seed, args, f"TEST {test} PASS"))
    return result


# BUILD AND RUN
def log_name(name):
    return os.path.join(OUT, "logs", re.sub(r"[^A-Za-z0-9_.-]", "_", name) + ".log")


def verilate(name, spec):
    top, files, defines = spec
    folder = os.path.join(OUT, name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    command = VERILATOR + defines + [
        "--top-module", top, "--Mdir", os.path.join(folder, "obj"), "-o", "sim",
    ] + files
    with open(log_name("verilate:" + name), "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            return subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=BUILD_LIMIT_S).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nwall-clock limit of {BUILD_LIMIT_S} s reached\n")
            return -1


def compile_all(names, all_builds):
    """One make shares its job slots among the C++ builds of every testbench."""
    makefile = os.path.join(OUT, "compile.mk")
    with open(makefile, "w") as handle:
        handle.write(".PHONY: all " + " ".join(names) + "\n")
        handle.write("all: " + " ".join(names) + "\n")
        for name in names:
            top = all_builds[name][0]
            handle.write(f"{name}:\n\t+$(MAKE) -C {name}/obj -f V{top}.mk > {log_name('compile:' + name)} 2>&1\n")
    try:
        subprocess.run(["make", "-k", "-j", str(JOBS), "-f", makefile], cwd=OUT, stdout=subprocess.DEVNULL,
                       stderr=subprocess.DEVNULL, timeout=BUILD_LIMIT_S)
    except subprocess.TimeoutExpired:
        print(f"compile: wall-clock limit of {BUILD_LIMIT_S} s reached")
    return [name for name in names if os.path.exists(os.path.join(OUT, name, "obj", "sim"))]


ERROR_LINE = re.compile(r"^%(Error|Fatal)|Assertion failed|\bFAIL\b|watchdog", re.MULTILINE)
FAILED_COUNT = re.compile(r"\b[1-9][0-9]* failed\b")
UNIT_PASS = re.compile(r"\bPASS\b|\b0 failed\b")


def run(test):
    name, build_name, seed, args, pass_line = test
    data = os.path.join(OUT, "data", re.sub(r"[^A-Za-z0-9_.-]", "_", name) + ".dat")
    command = [os.path.join(OUT, build_name, "obj", "sim"), f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{data}"] + args
    log = log_name(name)
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=RUN_LIMIT_S).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nwall-clock limit of {RUN_LIMIT_S} s reached\n")
            status = -1
    with open(log, errors="replace") as handle:
        text = handle.read()
    reason = ""
    if status != 0:
        reason = "time-out" if status == -1 else f"exit {status}"
    elif ERROR_LINE.search(text) or FAILED_COUNT.search(text):
        reason = "error in log"
    elif pass_line and pass_line not in text:
        reason = "no PASS line"
    elif not pass_line and not UNIT_PASS.search(text):
        reason = "no PASS line"
    elif not os.path.exists(data):
        reason = "no coverage data"
    return name, reason, time.time() - start, log, data


def build_and_run(all_builds, all_runs):
    shutil.rmtree(os.path.join(OUT, "data"), ignore_errors=True)
    os.makedirs(os.path.join(OUT, "logs"), exist_ok=True)
    os.makedirs(os.path.join(OUT, "data"))
    results = []

    # Top builds first, because they take longest
    names = sorted(all_builds, key=lambda name: (not name.startswith("top-"), name))
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        status = dict(zip(names, pool.map(lambda name: verilate(name, all_builds[name]), names)))
    verilated = [name for name in names if status[name] == 0]
    built = compile_all(verilated, all_builds)
    for name in names:
        if name in built:
            continue
        stage = "compile" if name in verilated else "verilate"
        print(f"BUILD FAIL  {name}  see {os.path.relpath(log_name(stage + ':' + name), ROOT)}", flush=True)
    print(f"{len(built)} of {len(names)} testbenches built, {time.time() - start:.0f} s", flush=True)

    ready = [test for test in all_runs if test[1] in built]
    for test in all_runs:
        if test[1] not in built:
            results.append((test[0], "build failed", 0.0, log_name("verilate:" + test[1]), None))
    ready.sort(key=lambda test: not test[1].startswith("top-"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        results.extend(pool.map(run, ready))
    return results


# COVERAGE DATA
FIELD = re.compile("\x01([a-zA-Z]+)\x02([^\x01]*)")


def merge(data_files, merged):
    command = ["verilator_coverage", "--write", merged] + data_files
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        return False
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(OUT, "annotated"), "--annotate-min", "1",
                    merged], cwd=ROOT, capture_output=True, text=True)
    return True


def points(merged):
    """Points of one source location summed over instances, builds and runs."""
    counts = collections.Counter()
    lines = {}
    unparsed = 0
    with open(merged) as handle:
        for text in handle:
            if text.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                unparsed += 1
                continue
            fields = dict(FIELD.findall("\x01" + match.group(1).lstrip("\x01")))
            if "f" not in fields or "l" not in fields or "t" not in fields:
                unparsed += 1
                continue
            kind = fields["t"]
            if kind == "user":
                key = (fields["f"], int(fields["l"]), kind, fields.get("o", ""),
                       re.sub(r"\.[^.]*$", "", fields.get("h", "")))
            else:
                key = (fields["f"], int(fields["l"]), kind, fields.get("o", ""), fields.get("n", ""))
            counts[key] += int(match.group(2))
            lines[key] = span(fields.get("S", ""))
    return counts, lines, unparsed


def span(text):
    result = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            result.update(range(int(low), int(high) + 1))
        elif part:
            result.add(int(part))
    return result


def exclusions():
    result = []
    problems = []
    if not os.path.exists(EXCLUSIONS):
        return result, problems
    for number, text in enumerate(open(EXCLUSIONS), 1):
        text = text.rstrip("\n")
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = text.split("\t")
        fields = [field.strip() for field in fields if field.strip()]
        if len(fields) != 3:
            problems.append(f"exclusions.txt:{number}: want file, lines or /pattern/, reason")
            continue
        path, where, reason = fields
        full = os.path.join(ROOT, path)
        if not os.path.exists(full):
            problems.append(f"exclusions.txt:{number}: {path} not found")
            continue
        source = open(full).read().splitlines()
        if where.startswith("/") and where.endswith("/"):
            pattern = re.compile(where[1:-1])
            chosen = {index + 1 for index, line in enumerate(source) if pattern.search(line)}
        else:
            low, _, high = where.partition("-")
            chosen = set(range(int(low), int(high or low) + 1))
        if not chosen:
            problems.append(f"exclusions.txt:{number}: {where} matches no line of {path}")
            continue
        result.append((path, chosen, reason))
    return result, problems


def excluded(key, covered_lines, rules):
    for path, chosen, _ in rules:
        if key[0] == path and (key[1] in chosen or (covered_lines and covered_lines <= chosen)):
            return True
    return False


# FIGURES
def unit_of(path):
    return path.split("/")[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(counts, lines, rules):
    line_hits = collections.defaultdict(dict)
    branch = collections.defaultdict(lambda: [0, 0])
    dropped = 0
    for key, count in counts.items():
        path, _, kind, comment, _ = key
        if not path.startswith("rtl/") or kind == "user":
            continue
        if excluded(key, lines[key], rules):
            dropped += 1
            continue
        for line in lines[key]:
            line_hits[path][line] = line_hits[path].get(line, True) and count > 0
        if comment in BRANCH_KINDS:
            branch[path][1] += 1
            branch[path][0] += count > 0
    per_file = {}
    for path in sorted(set(line_hits) | set(branch)):
        hit_lines = sum(line_hits[path].values())
        per_file[path] = (hit_lines, len(line_hits[path]), branch[path][0], branch[path][1])
    return per_file, dropped


def table(per_file, path):
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for file, values in per_file.items():
        for index, value in enumerate(values):
            units[unit_of(file)][index] += value
    total = [sum(values[index] for values in per_file.values()) for index in range(4)]
    header = f"{'unit':<44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"

    def row(name, values):
        return (f"{name:<44} {values[0]:>6}/{values[1]:<6} {percent(values[0], values[1]):6.1f} "
                f"{values[2]:>6}/{values[3]:<6} {percent(values[2], values[3]):6.1f}")

    text = [header]
    for unit in sorted(units):
        text.append(row(unit, units[unit]))
    text.append(row("total", total))
    text.append("")
    text.append(header.replace("unit", "file", 1))
    for file in sorted(per_file):
        text.append(row(file, per_file[file]))
    with open(path, "w") as handle:
        handle.write("\n".join(text) + "\n")
    return units, total


def cover_properties(counts, path):
    """Each cover property with its count per testbench scope; hit when any scope reached it."""
    grouped = collections.defaultdict(list)
    for key in sorted(key for key in counts if key[2] == "user"):
        file, line, _, name, scope = key
        grouped[(file, line, name)].append((scope, counts[key]))
    text = []
    hit = 0
    for (file, line, name), scopes in sorted(grouped.items()):
        reached = any(count for _, count in scopes)
        hit += reached
        text.append(f"{'hit' if reached else 'MISSED':<7} {name:<28} {file}:{line}")
        for scope, count in scopes:
            text.append(f"        {count:>9}  {scope}")
    with open(path, "w") as handle:
        handle.write("\n".join(text) + "\n")
    return hit, len(grouped)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--report-only", action="store_true", help="recompute the figures from merged.dat")
    options = parser.parse_args()
    os.chdir(ROOT)
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"missing tool: {tool}")
            print("COVERAGE FAIL")
            return 1
    rules, problems = exclusions()
    for problem in problems:
        print(problem)

    start = time.time()
    results = [] if options.report_only else build_and_run(builds(), runs())
    failed = []
    for name, reason, seconds, log, _ in sorted(results):
        if reason:
            failed.append(name)
            print(f"FAIL  {name}  {seconds:6.1f} s  {reason}, see {os.path.relpath(log, ROOT)}", flush=True)
    if not options.report_only:
        print(f"{len(results) - len(failed)} runs passed, {len(failed)} failed, {time.time() - start:.0f} s")

    # Coverage of a failed run still counts, because the code it ran was run
    data_files = sorted(data for *_, data in results if data and os.path.exists(data))
    merged = os.path.join(OUT, "merged.dat")
    if options.report_only:
        if not os.path.exists(merged):
            print("no merged.dat, run without --report-only first")
            print("COVERAGE FAIL")
            return 1
    elif not data_files or not merge(data_files, merged):
        print("no coverage data merged")
        print("COVERAGE FAIL")
        return 1
    counts, lines, unparsed = points(merged)
    if unparsed:
        problems.append(f"{unparsed} lines of merged.dat not parsed")
    per_file, dropped = figures(counts, lines, rules)
    units, total = table(per_file, os.path.join(OUT, "summary.txt"))
    covers_hit, covers = cover_properties(counts, os.path.join(OUT, "cover_properties.txt"))

    print(open(os.path.join(OUT, "summary.txt")).read().split("\n\n")[0])
    print(f"{dropped} points excluded by {len(rules)} rules of dv/coverage/exclusions.txt")
    print(f"cover properties: {covers_hit} of {covers} hit"
          f", see {os.path.relpath(os.path.join(OUT, 'cover_properties.txt'), ROOT)}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    reasons = []
    if line_percent < TARGET_PERCENT:
        reasons.append(f"lines {line_percent:.1f} % under {TARGET_PERCENT:.0f} %")
    if branch_percent < TARGET_PERCENT:
        reasons.append(f"branches {branch_percent:.1f} % under {TARGET_PERCENT:.0f} %")
    if failed:
        reasons.append(f"{len(failed)} runs failed")
    if options.report_only:
        reasons.append("figures recomputed from an earlier run")
    reasons.extend(problems)
    if reasons:
        print("COVERAGE FAIL: " + "; ".join(reasons))
        return 1
    print(f"COVERAGE PASS: lines {line_percent:.1f} %, branches {branch_percent:.1f} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
