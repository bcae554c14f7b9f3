#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv/mutants/mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv/mutants/waived.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
MAX_WAIVERS = 2
WALL_LIMIT_S = int(os.environ.get("MUTANT_WALL_LIMIT_S", "900"))

# TESTBENCH FAILURES
sys.path.insert(0, os.path.join(ROOT, "tools"))
from sim_log import ERROR_KIND, REPORT, RUNTIME  # noqa: E402

FAIL_LINE = re.compile(r"\bFAIL\b")
HANG = re.compile(r"watchdog|timeout|time-out|hang", re.IGNORECASE)


def table_rows():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                line = line.rstrip("\n")
                if not line.strip() or line.startswith("#"):
                    continue
                identifier, _, reason = line.partition("\t")
                if not reason.strip():
                    sys.exit(f"waiver {identifier} has no reason")
                waived[identifier.strip()] = reason.strip()
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{len(waived)} waivers listed, at most {MAX_WAIVERS} are allowed")
    return waived


def plusargs_of(test, cfg, seed):
    with open(os.path.join(ROOT, "dv/tests/top_tests.txt")) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields[:3] == [test, cfg, seed]:
                return " ".join(fields[3:])
    return ""


def command_of(test):
    fields = test.split(":")
    if fields[0] == "unit" and len(fields) == 3:
        return ["make", "--no-print-directory", "unit", f"U={fields[1]}", f"SEED={fields[2]}", "BUILD=build"]
    if fields[0] == "top" and len(fields) == 4:
        cfg, name, seed = fields[1], fields[2], fields[3]
        return ["make", "--no-print-directory", "top-test", f"TEST={name}", f"CFG={cfg}", f"SEED={seed}",
                f"PLUSARGS={plusargs_of(name, cfg, seed)}", "BUILD=build"]
    raise ValueError(f"unknown test {test}")


# COPIES
def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    for folder, subfolders, names in os.walk(ROOT):
        if os.path.abspath(folder) == ROOT:
            subfolders[:] = [name for name in subfolders if name not in ("build", ".git")]
        target = os.path.join(destination, os.path.relpath(folder, ROOT))
        os.makedirs(target, exist_ok=True)
        for name in names:
            # Scratch files of a compiler running in the work tree can vanish while they are copied.
            try:
                shutil.copy2(os.path.join(folder, name), os.path.join(target, name), follow_symlinks=False)
            except FileNotFoundError:
                pass


def apply(row, tree):
    """Write the new text over the old one in the copy; returns the line used, or None if it is gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if not (number <= len(lines) and lines[number - 1].strip() == row["old"]):
        # The line may have moved. Take it only where the old text is found exactly once.
        found = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(found) != 1:
            return None
        number = found[0]
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number


# RUNS
def run_test(test, tree, log):
    start = time.time()
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command_of(test), cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=WALL_LIMIT_S)
            status = result.returncode
        except subprocess.TimeoutExpired:
            status = None
    return status, time.time() - start


def verdict(status, log):
    """Outcome of one run and what showed it."""
    if status is None:
        return "time-out", f"wall-clock limit of {WALL_LIMIT_S} s"
    with open(log, errors="replace") as handle:
        text = handle.read().split("\n")
    runtime = any(RUNTIME.match(line) for line in text)
    for line in text:
        match = REPORT.match(line)
        if match and runtime:
            place, message = match.group(2), match.group(3)
            if "assertion" in message.lower():
                return "killed", f"assertion at {place}"
            kind = "watchdog" if HANG.search(message) else "$error" if match.group(1) == ERROR_KIND else "$fatal"
            return "killed", f"{kind} at {place}: {message[:80]}"
    for line in text:
        if FAIL_LINE.search(line) and not line.startswith("make"):
            kind = "watchdog" if HANG.search(line) else "FAIL line"
            return "killed", f"{kind}: {line.strip()[:80]}"
    if status == 0:
        return "survived", ""
    if not runtime:
        return "no build", "the copy did not compile"
    return "error", "non-zero exit without a testbench failure"


def baseline(test, folder):
    tree = os.path.join(folder, "tree")
    copy_tree(tree)
    log = os.path.join(folder, "test.log")
    status, seconds = run_test(test, tree, log)
    outcome, _ = verdict(status, log)
    shutil.rmtree(tree, ignore_errors=True)
    return test, outcome == "survived", seconds, log


def mutant(row, folder, keep):
    os.makedirs(folder, exist_ok=True)
    tree = os.path.join(folder, "tree")
    copy_tree(tree)
    number = apply(row, tree)
    if number is None:
        shutil.rmtree(tree, ignore_errors=True)
        return row, "line gone", f"{row['file']}:{row['line']} no longer holds the old text", 0.0, None
    log = os.path.join(folder, "test.log")
    status, seconds = run_test(row["test"], tree, log)
    outcome, detail = verdict(status, log)
    if number != int(row["line"]):
        detail = f"{detail} (line moved to {number})".strip()
    if not keep:
        shutil.rmtree(tree, ignore_errors=True)
    return row, outcome, detail, seconds, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", help="comma-separated units (the table's unit column)")
    parser.add_argument("--ids", help="comma-separated mutant ids")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", os.cpu_count() or 2)))
    parser.add_argument("--keep", action="store_true", help="keep each mutated copy")
    args = parser.parse_args()

    rows = table_rows()
    if args.units:
        wanted = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in wanted]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no mutants selected")
        return 1
    waived = waivers()
    build = os.path.abspath(os.path.join(ROOT, os.environ.get("BUILD", "build"), "mutants"))
    os.makedirs(build, exist_ok=True)

    # CLEAN RUNS
    tests = sorted({row["test"] for row in rows})
    clean = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        folders = {test: os.path.join(build, "clean", re.sub(r"[^A-Za-z0-9_.-]", "_", test)) for test in tests}
        for folder in folders.values():
            os.makedirs(folder, exist_ok=True)
        for test, passed, seconds, log in pool.map(lambda test: baseline(test, folders[test]), tests):
            clean[test] = passed
            state = "passes" if passed else f"FAILS, see {os.path.relpath(log, ROOT)}"
            print(f"clean  {test:28} {state}  {seconds:5.1f} s", flush=True)

    # MUTANTS
    runnable = [row for row in rows if clean[row["test"]]]
    passed, failed, skipped = 0, 0, 0
    for row in rows:
        if not clean[row["test"]]:
            failed += 1
            print(f"{row['id']:4} {row['unit']:8} not run   its test fails without the mutant ({row['test']})")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(mutant, row, os.path.join(build, row["id"]), args.keep) for row in runnable]
        results = sorted((job.result() for job in jobs), key=lambda result: result[0]["id"])
    for row, outcome, detail, seconds, log in results:
        note = detail
        if outcome == "killed":
            passed += 1
        elif outcome == "survived" and row["id"] in waived:
            skipped += 1
            note = "waived: " + waived[row["id"]].split(". ")[0][:70]
        else:
            failed += 1
            if log and outcome != "survived":
                note = f"{detail}, see {os.path.relpath(log, ROOT)}"
        print(f"{row['id']:4} {row['unit']:8} {outcome:9} {row['test']:28} {seconds:5.1f} s  {note}".rstrip(),
              flush=True)
    closing = f"{passed} passed, {failed} failed"
    print(closing + (f", {skipped} skipped" if skipped else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
