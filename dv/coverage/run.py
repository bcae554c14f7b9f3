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
sys.path.insert(0, os.path.join(ROOT, "dv"))
from suite import (BUILD, JOBS, known_failures, last_seconds, log_path, longest_first, rows,  # noqa: E402
                   unlisted_failure)

OUT = os.path.join(ROOT, BUILD, "coverage")
BUILD_LIMIT_S = int(os.environ.get("COVERAGE_BUILD_LIMIT_S", "2700"))
RUN_LIMIT_S = int(os.environ.get("COVERAGE_RUN_LIMIT_S", "1200"))
TARGET_PERCENT = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}  # arms of if, case and ?:
TAIL_LINES = 30  # of a failed build or run, printed with each line cut to TAIL_WIDTH characters
TAIL_WIDTH = 300

# Delete the precompiled headers and object files of each build once its binary is linked, because the runs
# need only the binary and the merge only the data files. The headers take about 166 MB for a unit bench and
# 277 MB for the two-slice top, 2.6 GB of the 3.1 GB that the folder held once every build had been linked.
OBJECT_SUFFIXES = (".gch", ".o", ".a")

# Unrolled loops of the testbench models inline a function call per pass, and tb_tracker_table grew past
# 500 MB of C++ without the unroll limit. The top-level builds outlast the unit builds by far and each
# compiles hundreds of C++ files, so every build gets half the jobs.
VERILATOR = ["verilator", "--cc", "--exe", "--main", "--build", "-j", str(max(2, JOBS // 2)), "--timing", "--assert",
             "--coverage-line", "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--unroll-count", "4", "dv/coverage/coverage.vlt"]

FAILURE = re.compile(r"^%(Error|Fatal)|Assertion failed|\bFAIL\b|watchdog|\bpassed, [1-9][0-9]* failed\b", re.M)

# Verilator's reports of $error, $fatal and failed assertions, and the lines that follow the stop at the first one
REPORTS = (re.compile(r"^(?:\[\d+\] )?%(Error|Fatal)(?:-\w+)?: (\S+:\d+): (?:Assertion failed in \S+: )?(.*)$"),)
NOTES = (re.compile(r"^%Error: \S+:\d+: Verilog \$stop$"), re.compile(r"^Aborting\.\.\.$"))


def files_of(*lists):
    return [name for path in lists for fields in rows(path) for name in fields]


def left_out(problems):
    """Top-level runs kept out of the coverage step, each with its reason."""
    listed = {}
    for number, text in enumerate(open(os.path.join(ROOT, "dv/coverage/runs_left_out.txt")), 1):
        fields = [field.strip() for field in text.rstrip("\n").split("\t") if field.strip()]
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) != 2 or fields[0] in listed:
            problems.append(f"runs_left_out.txt:{number}: want one run name, a tab and a reason")
            continue
        listed[fields[0]] = fields[1]
    return listed


def testbenches(skip, problems):
    """Top, files and defines of each testbench, and its runs as name, testbench, seed, plusargs, PASS line."""
    benches = {f"top-{cfg}": ("tb_eh", files_of(f"rtl/eh_{cfg}.f", *checkers, f"dv/tb/files_{cfg}.f"), defines)
               for cfg, checkers, defines in (("payload", ["dv/sva/top.f"], []),
                                              ("datahandling", ["dv/sva/top.f"], ["+define+EH_BUILD_DH"]),
                                              ("payload_x2", ["dv/sva/top.f", "dv/sva/top_x2.f"], []))}
    runs, skipped = [], []
    for unit, seed, *_ in rows("dv/tests/unit_tests.txt"):
        benches[f"unit-{unit}"] = (f"tb_{unit}", files_of(f"dv/unit/{unit}/files.f"), [])
        runs.append((f"unit:{unit}:{seed}", f"unit-{unit}", seed, [], re.compile(r"\bPASS\b|\b0 failed\b")))
    for test, cfg, seed, *extra in rows("dv/tests/top_tests.txt"):
        # Verilator randomizes every variable for START=random, the testbench included.
        args = [f"+test={test}"] + ["+verilator+rand+reset+2" if field == "START=random" else field
                                    for field in extra if field == "START=random" or not field.startswith("START=")]
        name = f"top:{cfg}:{test}:{seed}" + "".join(":" + f.lower() for f in extra if f.startswith("START="))
        if name in skip:
            skipped.append(name)
            continue
        if f"top-{cfg}" not in benches:
            problems.append(f"no coverage testbench for the build of {name}")
            continue
        runs.append((name, f"top-{cfg}", seed, args, re.compile(re.escape(f"TEST {test} PASS"))))
    for name in sorted(set(skip) - set(skipped)):
        problems.append(f"runs_left_out.txt names {name}, which is no run of dv/tests/top_tests.txt")
    print(f"{len(skipped)} runs left out, listed in dv/coverage/runs_left_out.txt", flush=True)
    return benches, runs


def run(command, log, limit):
    """Exit status of a command whose output goes to log, or None past its wall-clock limit, and the processor
    seconds of the command and the children it waited for, which the load of the machine changes little."""
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        deadline = time.time() + limit
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode, usage.ru_utime + usage.ru_stime
            if time.time() > deadline:
                process.kill()
                _, status, usage = os.wait4(process.pid, 0)
                process.returncode = os.waitstatus_to_exitcode(status)
                handle.write(f"\nwall-clock limit of {limit} s reached\n")
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(0.1)


def shorten(line):
    return line if len(line) <= TAIL_WIDTH else line[:TAIL_WIDTH] + " ..."


def tail(log, count=TAIL_LINES):
    """The last lines of a log, indented, or why it could not be read."""
    try:
        with open(log, errors="replace") as handle:
            lines = collections.deque(handle, count)
    except OSError as error:
        return f"    cannot read {os.path.relpath(log, ROOT)}: {error}\n"
    if not lines:
        return f"    {os.path.relpath(log, ROOT)} is empty\n"
    return "".join("    " + shorten(line.rstrip("\n")) + "\n" for line in lines)


def free_space():
    usage = shutil.disk_usage(OUT)
    return f"{usage.free / 2**30:.1f} GB free on the build folder's disk"


def remove_objects(folder):
    """Bytes freed by deleting the precompiled headers, objects and archives of a linked build."""
    freed = 0
    for entry in os.scandir(folder):
        if entry.is_file() and entry.name.endswith(OBJECT_SUFFIXES):
            freed += entry.stat().st_size
            os.remove(entry.path)
    return freed


def build(name, spec):
    top, files, defines = spec
    folder = os.path.join(OUT, name)
    shutil.rmtree(folder, ignore_errors=True)
    command = VERILATOR + defines + ["--top-module", top, "--Mdir", folder, "-o", "sim"] + files
    log = log_path(os.path.join(OUT, "logs"), "build:" + name)
    start = time.time()
    status, cpu = run(command, log, BUILD_LIMIT_S)
    if status == 0:
        freed = remove_objects(folder)
        print(f"built {name}  {time.time() - start:6.1f} s, {cpu:6.1f} s of processor time, "
              f"{freed / 2**20:.0f} MB of headers and objects deleted", flush=True)
        return True, cpu

    # A single write keeps the lines of the log together while other builds print.
    reason = "time-out" if status is None else f"exit {status}"
    sys.stdout.write(f"FAILED to build {name}  {time.time() - start:6.1f} s, {cpu:6.1f} s of processor time, "
                     f"{reason}, {free_space()}, last lines of {os.path.relpath(log, ROOT)}:\n{tail(log)}")
    sys.stdout.flush()
    return False, cpu


def simulate(test):
    name, bench, seed, args, pass_line = test
    data = os.path.join(OUT, "data", re.sub(r"[^A-Za-z0-9_.-]", "_", name) + ".dat")
    log = log_path(os.path.join(OUT, "logs"), name)
    start = time.time()
    status, cpu = run([os.path.join(OUT, bench, "sim"), f"+verilator+seed+{seed}",
                       f"+verilator+coverage+file+{data}"] + args, log, RUN_LIMIT_S)
    with open(log, errors="replace") as handle:
        text = handle.read()
    reason = ("time-out" if status is None else f"exit {status}" if status else "error in log" if FAILURE.search(text)
              else "no PASS line" if not pass_line.search(text) else "" if os.path.exists(data) else "no coverage data")
    return (name, reason, time.time() - start, cpu, log, data if status is not None and os.path.exists(data) else None,
            status)


def exclusions(problems):
    """Excluded lines of each file: first-last line or /regex/, each with its reason."""
    rules = collections.defaultdict(set)
    for number, text in enumerate(open(os.path.join(ROOT, "dv/coverage/exclusions.txt")), 1):
        fields = [field.strip() for field in text.split("\t") if field.strip()]
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) != 3 or not os.path.exists(os.path.join(ROOT, fields[0])):
            problems.append(f"exclusions.txt:{number}: want an existing file, lines or /pattern/, and a reason")
            continue
        source = open(os.path.join(ROOT, fields[0])).read().splitlines()
        where = fields[1]
        if where.startswith("/") and where.endswith("/"):
            chosen = {i + 1 for i, line in enumerate(source) if re.search(where[1:-1], line)}
        else:
            low, _, high = where.partition("-")
            chosen = set(range(int(low), int(high or low) + 1))
        if not chosen:
            problems.append(f"exclusions.txt:{number}: {where} matches no line of {fields[0]}")
        rules[fields[0]] |= chosen
    return rules


def excluded_bins(problems):
    """Bins that no legal stimulus can reach, each with its reason."""
    listed = {}
    for number, text in enumerate(open(os.path.join(ROOT, "dv/coverage/bins_excluded.txt")), 1):
        fields = [field.strip() for field in text.rstrip("\n").split("\t") if field.strip()]
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) != 2 or fields[0] in listed:
            problems.append(f"bins_excluded.txt:{number}: want one bin name, a tab and a reason")
            continue
        listed[fields[0]] = fields[1]
    return listed


def check_bins(bins, listed, problems):
    """Every bin is hit or listed, and every listed bin exists and was missed."""
    if not bins:
        problems.append("no covergroup bins in the data")
        return
    for name in sorted(set(listed) - set(bins)):
        problems.append(f"bins_excluded.txt names {name}, which is no bin of the data")
    hit = sorted(name for name in listed if bins.get(name, 0) > 0)
    if hit:
        problems.append(f"{len(hit)} listed bins were hit: {' '.join(hit)}")
    missed = sorted(name for name, count in bins.items() if count == 0 and name not in listed)
    if missed:
        problems.append(f"{len(missed)} bins missed and not listed: {' '.join(missed)}")


def check_cover_points(covers, problems):
    """The status of every cover point of the plan names a test of the suite, or says why none is needed, and
    every cover property that a point names is in the data."""
    suites = {fields[0] for path in ("dv/tests/top_tests.txt", "dv/tests/unit_tests.txt") for fields in rows(path)}
    text = open(os.path.join(ROOT, "doc/verification_plan.rst")).read()
    section = re.search(r"^Cover points\n-+\n(.*?)^\S[^\n]*\n-+\n", text, re.M | re.S)
    status, named = {}, collections.defaultdict(list)
    point, column = None, None
    for line in (section.group(1) if section else "").splitlines():
        border = re.match(r"^=+ +=+ +(=+)\s*$", line)
        if border:
            column, point = border.start(1), None
        elif line.startswith("="):
            column, point = None, None
        elif column and line[:column].strip().startswith("CP-"):
            point = line.split()[0]
            status[point] = line[column:].strip()
        elif column and point and line.strip():
            status[point] += " " + line[column:].strip()
        if column and point:
            named[point] += re.findall(r"``(c_[a-z0-9_]+)``", line[:column])
    properties = {name for _, name in covers}
    for point, names in sorted(named.items()):
        for name in names:
            if name not in properties:
                problems.append(f"cover point {point} names {name}, which is no cover property of the data")
    if not status:
        problems.append("no cover point read from the Cover points section of doc/verification_plan.rst")
    for point, words in sorted(status.items()):
        tests = re.findall(r"``([a-z0-9_]+)``", words)
        unknown = [test for test in tests if test not in suites]
        if "not yet covered" in words or not (tests or "not required" in words or "unreachable" in words):
            problems.append(f"cover point {point} has no test: {words}")
        elif unknown:
            problems.append(f"cover point {point} names tests outside the suites: {' '.join(unknown)}")
    return len(status)


def points(data):
    """Key, count and source lines of every point of a coverage data file."""
    for text in open(data):
        match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
        if match:
            fields = dict(re.findall("\x01([a-zA-Z]+)\x02([^\x01]*)", match.group(1)))
            names = {"user": fields["h"].rsplit(".", 1)[-1], "covergroup": fields["h"]}
            last = names.get(fields["t"], fields.get("n", ""))
            key = (fields["f"], int(fields["l"]), fields["t"], fields.get("o", ""), last)
            yield key, int(match.group(2)), {line for part in fields.get("S", "").split(",") if part
                                              for line in range(int(part.split("-")[0]), int(part.split("-")[-1]) + 1)}


def counted(key, span, rules):
    path, line, kind = key[:3]
    return (kind not in ("covergroup", "user") and path.startswith("rtl/") and line not in rules[path]
            and not (span and span <= rules[path]))


def figures(merged, rules):
    """Lines, branches, cover properties and covergroup bins of the merged data. A point is summed over
    instances, builds and runs, and a line counts as hit when every point on it was hit."""
    counts, spans = collections.Counter(), {}
    for key, count, span in points(merged):
        counts[key] += count
        spans[key] = span
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(list)
    covers = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    for key, count in counts.items():
        path, line, kind, comment, last = key
        if kind == "covergroup":
            bins[last] += count
        elif kind == "user":
            covers[(path, comment)] += count
        elif counted(key, spans[key], rules):
            for number in spans[key]:
                lines[path][number] = lines[path].get(number, True) and count > 0
            if comment in BRANCH_KINDS:
                branches[path].append(count > 0)
    return {path: (sum(lines[path].values()), len(lines[path]), sum(branches[path]), len(branches[path]))
            for path in sorted(set(lines) | set(branches))}, covers, bins


def rank(rules):
    """Order the runs of the last full run by the RTL points and cover properties each adds to those before it,
    greedily."""
    hit = {}
    for name in sorted(os.listdir(os.path.join(OUT, "data"))):
        hit[name[:-4]] = {key[:2] + key[3:4] if key[2] == "user" else key
                          for key, count, span in points(os.path.join(OUT, "data", name))
                          if count and (key[2] == "user" or counted(key, span, rules))}
    covered = set()
    print(f"{'new':>6} {'total':>7}  run")
    while hit:
        name = max(sorted(hit), key=lambda run: len(hit[run] - covered))
        new = hit.pop(name) - covered
        if not new:
            break
        covered |= new
        print(f"{len(new):>6} {len(covered):>7}  {name}")
    print(f"{len(hit)} runs add no point to those above: " + " ".join(sorted(hit)))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(per_file, covers, bins, listed):
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, values in per_file.items():
        units[path.split("/")[1]] = [a + b for a, b in zip(units[path.split("/")[1]], values)]
    total = [sum(values[i] for values in per_file.values()) for i in range(4)]

    def row(name, v):
        return (f"{name:<44} {v[0]:>6}/{v[1]:<6} {percent(v[0], v[1]):6.1f} "
                f"{v[2]:>6}/{v[3]:<6} {percent(v[2], v[3]):6.1f}")

    head = f"{'unit':<44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"
    summary = [head] + [row(unit, units[unit]) for unit in sorted(units)] + [row("total", total)]
    with open(os.path.join(OUT, "summary.txt"), "w") as handle:
        handle.write("\n".join(summary + ["", head.replace("unit", "file", 1)] +
                               [row(path, per_file[path]) for path in per_file]) + "\n")
    with open(os.path.join(OUT, "cover_properties.txt"), "w") as handle:
        for (path, name), count in sorted(covers.items()):
            handle.write(f"{'hit' if count else 'MISSED':<7} {count:>9}  {name:<28} {path}\n")

    # COVERGROUPS
    groups = collections.defaultdict(lambda: [0, 0])
    with open(os.path.join(OUT, "covergroups.txt"), "w") as handle:
        for name, count in sorted(bins.items()):
            mark = "hit" if count else "listed" if name in listed else "MISSED"
            handle.write(f"{mark:<7} {count:>9}  {name}{'  ' + listed[name] if name in listed else ''}\n")
            group = groups[name.split(".")[0]]
            group[0] += count > 0
            group[1] += 1
    summary += ["", f"{'covergroup':<44} {'bins':>13} {'%':>6}"]
    summary += [f"{name:<44} {hit:>6}/{total:<6} {percent(hit, total):6.1f}"
                for name, (hit, total) in sorted(groups.items())]
    print("\n".join(summary))
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--report-only", action="store_true", help="recompute the figures from merged.dat")
    parser.add_argument("--rank", action="store_true", help="order the runs of data/ by the points each adds")
    parser.add_argument("--only", metavar="REGEX", help="build and run only the runs whose name matches")
    options = parser.parse_args()
    missing = [tool for tool in ("verilator", "verilator_coverage") if shutil.which(tool) is None]
    if missing:
        print(f"missing tool: {' '.join(missing)}\nCOVERAGE FAIL")
        return 1
    known, problems = known_failures("coverage")
    failed = []
    rules = exclusions(problems)
    unreachable = excluded_bins(problems)
    skip = left_out(problems)
    if options.rank:
        rank(rules)
        return 0
    merged_data = os.path.join(OUT, "merged.dat")

    if not options.report_only:
        start = time.time()
        benches, runs = testbenches(skip, problems)
        if options.only:
            runs = [test for test in runs if re.search(options.only, test[0])]
            benches = {name: benches[name] for name in sorted({test[1] for test in runs})}
        shutil.rmtree(os.path.join(OUT, "data"), ignore_errors=True)
        for folder in ("logs", "data"):
            os.makedirs(os.path.join(OUT, folder), exist_ok=True)
        # The runs of a testbench start as soon as it is built, so the other runs fill the cores while the
        # two-slice testbench, by far the longest build, still compiles. It is built first, then the other
        # top-level testbenches, because with few cores the builds run one or two at a time. A testbench's
        # runs start longest first by the times of the last make test in the build folder.
        built, build_cpu, started = {}, 0.0, []
        order = sorted(benches, key=lambda name: (not name.startswith("top-"), name != "top-payload_x2"))
        seconds = last_seconds()
        with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as run_pool, \
                concurrent.futures.ThreadPoolExecutor(max_workers=max(1, JOBS // 2)) as build_pool:
            builds = {build_pool.submit(build, name, benches[name]): name for name in order}
            for future in concurrent.futures.as_completed(builds):
                name = builds[future]
                built[name], cpu = future.result()
                build_cpu += cpu
                if built[name]:
                    mine = {test[0]: test for test in runs if test[1] == name}
                    started += [run_pool.submit(simulate, mine[test]) for test in longest_first(mine, seconds)]
            print(f"{sum(built.values())} of {len(built)} testbenches built, {time.time() - start:.0f} s, "
                  f"{build_cpu:.0f} s of processor time", flush=True)
            results = [future.result() for future in started]
        results += [(test[0], "build failed", 0.0, 0.0, log_path(os.path.join(OUT, "logs"), "build:" + test[1]), None,
                     None) for test in runs if not built[test[1]]]
        listed = []
        for name, reason, seconds, cpu, log, _, status in sorted(results):
            if not reason:
                print(f"PASS  {name}  {seconds:6.1f} s, {cpu:6.1f} s of processor time")
                continue
            why = "" if name not in known else "its testbench did not build" if reason == "build failed" else \
                unlisted_failure(open(log, errors="replace").read(), status, known[name], REPORTS, NOTES)
            (listed if name in known and not why else failed).append(name)
            note = "" if name not in known else f"listed as a known issue, but {why}, " if why else "known issue, "
            print(f"FAIL  {name}  {seconds:6.1f} s, {cpu:6.1f} s of processor time  {note}{reason}, "
                  f"see {os.path.relpath(log, ROOT)}", flush=True)
            if reason != "build failed":
                print(f"  last lines of the log:\n{tail(log)}", end="", flush=True)
        print(f"{len(results) - len(failed) - len(listed)} runs passed, {len(listed)} failed as listed known issues, "
              f"{len(failed)} failed otherwise, {sum(result[3] for result in results):.0f} s of processor time")
        for bench in sorted(name for name in benches if name.startswith("top-")):
            mine = [result for result in results if result[0].startswith(f"top:{bench[4:]}:")]
            if mine:
                print(f"{bench}: {len(mine)} runs, {sum(result[3] for result in mine):.0f} s of processor time, "
                      f"the longest {max(result[2] for result in mine):.0f} s")
        print(f"coverage runs done, {time.time() - start:.0f} s in all", flush=True)

        # A failed run, a listed one included, counts only when it reached its end, because a failed check does
        # not undo the code the run went through while a run cut short by a time-out or $fatal has no data.
        data = sorted(result[5] for result in results if result[5])
        merged = subprocess.run(["verilator_coverage", "--write", merged_data] + data, cwd=ROOT,
                                capture_output=True, text=True) if data else None
        if not merged or merged.returncode:
            print((merged.stdout + merged.stderr if merged else "") + "no coverage data merged\nCOVERAGE FAIL")
            return 1
    elif not os.path.exists(merged_data):
        print("no merged.dat, run without --report-only first\nCOVERAGE FAIL")
        return 1

    per_file, covers, bins = figures(merged_data, rules)
    total = report(per_file, covers, bins, unreachable)
    check_bins(bins, unreachable, problems)
    cover_points = check_cover_points(covers, problems)
    print(f"{sum(len(lines) for lines in rules.values())} lines excluded by dv/coverage/exclusions.txt")
    print(f"cover properties: {sum(count > 0 for count in covers.values())} of {len(covers)} hit, "
          f"see {os.path.relpath(os.path.join(OUT, 'cover_properties.txt'), ROOT)}")
    print(f"covergroup bins: {sum(count > 0 for count in bins.values())} of {len(bins)} hit, "
          f"{sum(name in bins and not bins[name] for name in unreachable)} listed in dv/coverage/bins_excluded.txt, "
          f"see {os.path.relpath(os.path.join(OUT, 'covergroups.txt'), ROOT)}")
    print(f"cover points of the plan: {cover_points} read")
    reasons = [f"{kind} {percent(hit, all_):.1f} % under {TARGET_PERCENT:.0f} %"
               for kind, hit, all_ in (("lines", total[0], total[1]), ("branches", total[2], total[3]))
               if percent(hit, all_) < TARGET_PERCENT]
    reasons += [f"{len(failed)} runs failed"] if failed else []
    reasons += ["figures recomputed from an earlier run"] if options.report_only else []
    reasons += [f"only the runs matching {options.only}"] if options.only else []
    if reasons + problems:
        print("COVERAGE FAIL: " + "; ".join(reasons + problems))
        return 1
    print(f"COVERAGE PASS: lines {percent(total[0], total[1]):.1f} %, branches {percent(total[2], total[3]):.1f} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
