#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
MAX_WAIVERS = 2
WALL_LIMIT_S = int(os.environ.get("MUTANT_WALL_LIMIT_S", "900"))

sys.path[:0] = [os.path.join(ROOT, "tools"), os.path.join(ROOT, "dv")]
from sim_log import ERROR_KIND, REPORT, RUNTIME  # noqa: E402
from suite import JOBS, rows, run, tests  # noqa: E402
from equiv import PROOFS, prove  # noqa: E402

HANG = re.compile(r"watchdog|timeout|time-out|hang", re.IGNORECASE)


def waivers():
    waived = {identifier: " ".join(reason) for identifier, *reason in rows("dv/mutants/waived.tsv")}
    if any(not reason for reason in waived.values()) or len(waived) > MAX_WAIVERS:
        sys.exit(f"every waiver needs a reason, and at most {MAX_WAIVERS} are allowed")
    return waived


def copy_tree(destination):
    shutil.rmtree(destination, ignore_errors=True)
    # Scratch files of a compiler running in the work tree can vanish while they are copied.
    shutil.copytree(ROOT, destination, symlinks=True, ignore_dangling_symlinks=True,
                    ignore=lambda folder, names: ["build", ".git"] if folder == ROOT else [],
                    copy_function=lambda src, dst: os.path.exists(src) and shutil.copy2(src, dst))


def apply(row, tree):
    """Writes the new text over the old one; returns the line used, or None if the old text is gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    found = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
    # The line may have moved. It is then taken only where the old text is found exactly once.
    number = int(row["line"]) if int(row["line"]) in found else found[0] if len(found) == 1 else None
    if number is not None:
        line = lines[number - 1]
        lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
    return number


def verdict(status, log):
    """Outcome of one run and what showed it."""
    if status is None:
        return "time-out", f"wall-clock limit of {WALL_LIMIT_S} s"
    with open(log, errors="replace") as handle:
        text = handle.read().split("\n")
    runtime = any(RUNTIME.match(line) for line in text)
    for match in filter(None, map(REPORT.match, text) if runtime else []):
        place, message = match.group(2), match.group(3)
        if "assertion" in message.lower():
            return "killed", f"assertion at {place}"
        kind = "watchdog" if HANG.search(message) else "$error" if match.group(1) == ERROR_KIND else "$fatal"
        return "killed", f"{kind} at {place}: {message[:80]}"
    for line in text:
        if re.search(r"\bFAIL\b", line) and not line.startswith("make"):
            return "killed", f"{'watchdog' if HANG.search(line) else 'FAIL line'}: {line.strip()[:80]}"
    if status == 0:
        return "survived", ""
    return ("error", "non-zero exit without a testbench failure") if runtime else \
        ("no build", "the copy did not compile")


def overlay(source, tree):
    """Copies every file below source into the tree at the same relative path."""
    for folder, _, names in os.walk(source):
        for name in names:
            path = os.path.join(folder, name)
            target = os.path.join(tree, os.path.relpath(path, source))
            os.makedirs(os.path.dirname(target), exist_ok=True)
            shutil.copy2(path, target)


def command(test):
    """Make command of a suite test, or of a top-level test named top:cfg:test:seed outside the lists."""
    if test in COMMANDS:
        return COMMANDS[test]
    kind, cfg, name, seed = test.split(":")
    assert kind == "top", test
    return ["make", "--no-print-directory", "top-test", f"TEST={name}", f"CFG={cfg}", f"SEED={seed}",
            "BUILD=build"]


def trial(test, folder, row=None, keep=False, extra=None):
    """Runs the test on a copy of the tree, with the mutant applied when there is one.

    row is one table row, or a list of rows that make one planted bug together."""
    tree, log = os.path.join(folder, "tree"), os.path.join(folder, "test.log")
    copy_tree(tree)
    if extra:
        overlay(extra, tree)
    edits = row if isinstance(row, list) else [row] if row else []
    moved = []
    for edit in edits:
        number = apply(edit, tree)
        if number is None:
            shutil.rmtree(tree, ignore_errors=True)
            return "line gone", f"{edit['file']}:{edit['line']} no longer holds the old text", 0.0, None
        if number != int(edit["line"]):
            moved.append(f"{edit['line']} to {number}")
    start = time.time()
    outcome, detail = verdict(run(command(test), log, WALL_LIMIT_S, cwd=tree), log)
    if moved:
        detail = f"{detail} (line moved: {', '.join(moved)})".strip()
    if not keep:
        shutil.rmtree(tree, ignore_errors=True)
    return outcome, detail, time.time() - start, log


COMMANDS = dict(tests(build="build"))


def table_of(name, args):
    with open(os.path.join(ROOT, "dv/mutants", name)) as handle:
        table = [dict(zip(COLUMNS, line.rstrip("\n").split("\t"))) for line in handle
                 if line.strip() and not line.startswith(("#", "id\t"))]
    return [row for row in table if (not args.units or row["unit"] in args.units.split(","))
            and (not args.ids or row["id"] in args.ids.split(","))]


def planted(args):
    """Runs each planted bug of planted.tsv, whose rows of one id are applied together. A bug counts
    only when its test passes on the clean copy and fails by the testbench's cycle watchdog."""
    bugs = {}
    for row in table_of("planted.tsv", args):
        bugs.setdefault(row["id"], []).append(row)
    if not bugs:
        print("no planted bugs selected")
        return 1
    if any(len({row["test"] for row in edits}) != 1 for edits in bugs.values()):
        sys.exit("every row of one planted bug must name the same test")
    extra = os.path.abspath(args.overlay) if args.overlay else None
    build = os.path.join(ROOT, os.environ.get("BUILD", "build"), "planted")
    failed = 0
    for identifier, edits in sorted(bugs.items()):
        test = edits[0]["test"]
        outcome, detail, seconds, log = trial(test, os.path.join(build, "clean-" + identifier), None,
                                              args.keep, extra)
        if outcome != "survived":
            failed += 1
            print(f"{identifier:4} {edits[0]['unit']:8} not run   {test} fails without the bug: {detail}, see {log}")
            continue
        print(f"clean  {test:28} passes  {seconds:5.1f} s", flush=True)
        outcome, detail, seconds, log = trial(test, os.path.join(build, identifier), edits, args.keep, extra)
        watchdog = outcome == "killed" and detail.startswith("watchdog")
        failed += not watchdog
        note = detail if watchdog else f"not a watchdog failure: {outcome} {detail}, see {log}"
        print(f"{identifier:4} {edits[0]['unit']:8} {outcome:9} {test:28} {seconds:5.1f} s  {note}".rstrip(),
              flush=True)
    print(f"{len(bugs) - failed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", help="comma-separated units (the table's unit column)")
    parser.add_argument("--ids", help="comma-separated mutant ids")
    parser.add_argument("--jobs", type=int, default=JOBS)
    parser.add_argument("--keep", action="store_true", help="keep each mutated copy")
    parser.add_argument("--planted", action="store_true",
                        help="run the planted bugs of dv/mutants/planted.tsv instead of the mutants")
    parser.add_argument("--overlay", help="folder whose files are copied into every copy, for a test "
                        "not yet in the tree")
    args = parser.parse_args()

    if args.planted:
        return planted(args)
    table = table_of("mutants.tsv", args)
    if not table:
        print("no mutants selected")
        return 1
    unknown = sorted({row["test"] for row in table} - set(COMMANDS))
    if unknown:
        sys.exit(f"tests not in the suite lists: {' '.join(unknown)}")
    waived = waivers()
    build = os.path.join(ROOT, os.environ.get("BUILD", "build"), "mutants")
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)

    # CLEAN RUNS
    names = sorted({row["test"] for row in table})
    clean = {}
    for test, (outcome, _, seconds, log) in zip(names, pool.map(
            lambda test: trial(test, os.path.join(build, "clean", re.sub(r"[^A-Za-z0-9_.-]", "_", test))), names)):
        clean[test] = outcome == "survived"
        state = "passes" if clean[test] else f"FAILS, see {os.path.relpath(log, ROOT)}"
        print(f"clean  {test:28} {state}  {seconds:5.1f} s", flush=True)

    # MUTANTS
    passed = failed = skipped = 0
    for row in table:
        if not clean[row["test"]]:
            failed += 1
            print(f"{row['id']:4} {row['unit']:8} not run   its test fails without the mutant ({row['test']})")
    runnable = [row for row in table if clean[row["test"]]]
    results = pool.map(lambda row: trial(row["test"], os.path.join(build, row["id"]), row, args.keep), runnable)
    for row, (outcome, detail, seconds, log) in sorted(zip(runnable, results), key=lambda pair: pair[0]["id"]):
        note = detail
        if outcome == "killed":
            passed += 1
        elif outcome == "survived" and row["id"] in PROOFS:
            # a survivor with an equivalence proof counts only while the proof passes
            status, proof, _ = prove(row["id"], os.path.join(build, "equiv"))
            if status == "PASS" and row["id"] in waived:
                skipped += 1
                note = f"equivalent: {proof}"
            else:
                failed += 1
                note = f"equivalence {status}: {proof}"
        elif outcome == "survived" and row["id"] in waived:
            skipped += 1
            note = "waived: " + waived[row["id"]].split(". ")[0][:70]
        else:
            failed += 1
            note = f"{detail}, see {os.path.relpath(log, ROOT)}" if log and outcome != "survived" else note
        print(f"{row['id']:4} {row['unit']:8} {outcome:9} {row['test']:28} {seconds:5.1f} s  {note}".rstrip(),
              flush=True)
    print(f"{passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
