#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
FAULT_DEPTH = 16

sys.path.insert(0, str(ROOT / "dv"))
from suite import JOBS  # noqa: E402

# Tasks start longest first, timed by the last run's log in the build folder, so the longest proof does not
# start last and hold the step alone. A build folder without logs takes these times from the plan's table.
FIRST_RUN_SECONDS = {"eh_tracker_table_order": 490, "eh_tracker_table_unique": 316}


def tasks_of(sby):
    match = re.search(r"^\[tasks\]\n(.*?)(?=^\[)", sby.read_text(), re.S | re.M)
    return [line.split()[0] for line in match.group(1).splitlines() if line.strip()] if match else [None]


def name_of(sby, task):
    return sby.stem + (f"_{task}" if task else "")


def last_seconds(build, name):
    """Wall time of the task in its last log, or the plan's figure when there is none."""
    try:
        found = re.findall(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", (build / f"{name}.log").read_text())
    except OSError:
        found = []
    return int(found[-1]) if found else FIRST_RUN_SECONDS.get(name, 0)


def run(sby, task, build, timeout, cwd=HERE, name=None):
    """Status from the DONE line of SymbiYosys, and the assertions it reports failed."""
    name = name or name_of(sby, task)
    start = time.monotonic()
    try:
        result = subprocess.run(["sby", "-f", "-d", str(build / name), sby.name] + ([task] if task else []),
                                cwd=cwd, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return name, "TIMEOUT", time.monotonic() - start, []
    log = result.stdout + result.stderr
    (build / f"{name}.log").write_text(log)
    done = re.findall(r"DONE \((\w+), rc=\d+\)", log)
    status = done[-1] if done and not (result.returncode and done[-1] == "PASS") else "ERROR"
    failed = {m.replace("\\", "").split(".")[-1] for m in re.findall(r"summary:\s+failed assertion \S*?([\w\[\]\\.]+) at", log)}
    return name, status, time.monotonic() - start, sorted(failed)


def run_fault(index, row, build, timeout):
    copy = build / "faults" / f"{index:02d}"
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    shutil.copytree(HERE, copy / "dv" / "formal", ignore=shutil.ignore_patterns("*.py", "*.tsv"))
    target = copy / row["file"]
    text = target.read_text()
    # \n in a row stands for a line break, so a fault can name the lines around a repeated statement
    old, new = row["old"].replace("\\n", "\n"), row["new"].replace("\\n", "\n")
    if text.count(old) != 1:
        return f"fault {index:02d}", "STALE", 0.0, []
    target.write_text(text.replace(old, new))

    # A fault must show as a real counterexample, so proofs become BMC runs without the induction
    # invariants, which would otherwise fail first. A row may give its own depth and harness parameters,
    # for a fault that shows only from a state that reset does not reach within the depth.
    sby = copy / "dv" / "formal" / f"{row['sby']}.sby"
    depth = row.get("depth") or FAULT_DEPTH
    script = re.sub(r"^((?:~?\w+: )?)depth \d+$", rf"\g<1>depth {depth}",
                    sby.read_text().replace("mode prove", "mode bmc"), flags=re.M)
    options = " " + row["options"] if row.get("options") else ""
    script = re.sub(r"^(.*read_slang .*)$", rf"\1{options}", script, flags=re.M)
    if "INVARIANTS" in sby.with_name(f"{row['sby']}_props.sv").read_text():
        script = re.sub(r"^(.*read_slang (?:(?!INVARIANTS=).)*)$", r"\1 -G INVARIANTS=0", script, flags=re.M)
    sby.write_text(script)
    return run(sby, row["task"] or None, copy, timeout, cwd=sby.parent, name=f"fault_{index:02d}")


def main():
    parser = argparse.ArgumentParser(description="Run every proof in dv/formal, PASS only.")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build") + "/formal")
    parser.add_argument("--jobs", type=int, default=JOBS)
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("--faults", action="store_true",
                        help="apply each row of faults.tsv to a copy of the RTL and require a FAIL")
    parser.add_argument("only", nargs="*", help="run only these .sby files")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)

    if args.faults:
        with open(HERE / "faults.tsv", newline="") as table:
            rows = [(i, row) for i, row in enumerate(csv.DictReader(table, delimiter="\t"), start=1)
                    if not args.only or row["sby"] in args.only]
        jobs = [pool.submit(run_fault, i, row, build, args.timeout) for i, row in rows]
        wanted, closing = "FAIL", "{} faults caught, {} missed"
    else:
        files = [f for f in sorted(HERE.glob("*.sby")) if not args.only or f.stem in args.only or f.name in args.only]
        tasks = sorted(((f, t) for f in files for t in tasks_of(f)),
                       key=lambda task: -last_seconds(build, name_of(*task)))
        jobs = [pool.submit(run, f, t, build, args.timeout) for f, t in tasks]
        wanted, closing = "PASS", "{} passed, {} failed"

    good = bad = 0
    for job in concurrent.futures.as_completed(jobs):
        name, status, seconds, failed = job.result()
        print(f"{name:32s} {status:8s} {seconds:7.1f} s  {' '.join(failed)}".rstrip(), flush=True)
        good, bad = good + (status == wanted), bad + (status != wanted)
    print(closing.format(good, bad))
    return 0 if bad == 0 and good > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
