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


def tasks_of(sby):
    text = sby.read_text()
    match = re.search(r"^\[tasks\]\n(.*?)(?=^\[)", text, re.S | re.M)
    if not match:
        return [None]
    return [line.split()[0] for line in match.group(1).splitlines() if line.strip()]


def run(sby, task, build, timeout, cwd=HERE, name=None):
    name = name or sby.stem + (f"_{task}" if task else "")
    workdir = build / name
    command = ["sby", "-f", "-d", str(workdir), sby.name]
    if task:
        command.append(task)
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=cwd, capture_output=True, text=True, timeout=timeout)
        log = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return name, "TIMEOUT", time.monotonic() - start, []
    (build / f"{name}.log").write_text(log)
    status = "ERROR"
    failed = []
    for line in log.splitlines():
        match = re.search(r"DONE \((\w+), rc=\d+\)", line)
        if match:
            status = match.group(1)
        match = re.search(r"summary:\s+failed assertion \S*?([\w\[\]\\.]+) at", line)
        if match:
            failed.append(match.group(1).replace("\\", "").split(".")[-1])
    if result.returncode != 0 and status == "PASS":
        status = "ERROR"
    return name, status, time.monotonic() - start, sorted(set(failed))


def run_fault(index, row, build, timeout):
    copy = build / "faults" / f"{index:02d}"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    shutil.copytree(HERE, copy / "dv" / "formal", ignore=shutil.ignore_patterns("*.py", "*.tsv"))
    target = copy / row["file"]
    text = target.read_text()
    if text.count(row["old"]) != 1:
        return f"fault {index:02d}", "STALE", 0.0, []
    target.write_text(text.replace(row["old"], row["new"]))

    # A fault must show as a real counterexample, so proofs become BMC runs without the induction
    # invariants, which would otherwise fail first.
    sby = copy / "dv" / "formal" / f"{row['sby']}.sby"
    props = sby.with_name(f"{row['sby']}_props.sv").read_text()
    script = sby.read_text().replace("mode prove", "mode bmc")
    script = re.sub(r"^depth \d+$", f"depth {FAULT_DEPTH}", script, flags=re.M)
    if "INVARIANTS" in props:
        script = re.sub(r"^(.*read_slang .*)$", r"\1 -G INVARIANTS=0", script, flags=re.M)
    sby.write_text(script)
    return run(sby, row["task"] or None, copy, timeout, cwd=sby.parent, name=f"fault_{index:02d}")


def main():
    parser = argparse.ArgumentParser(description="Run every proof in dv/formal, PASS only.")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build") + "/formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--faults", action="store_true", help="apply each row of faults.tsv to a copy of the RTL and require a FAIL")
    parser.add_argument("only", nargs="*", help="run only these .sby files")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    if args.faults:
        with open(HERE / "faults.tsv", newline="") as table:
            rows = list(enumerate(csv.DictReader(table, delimiter="\t"), start=1))
        if args.only:
            rows = [(i, row) for i, row in rows if row["sby"] in args.only]
        caught = missed = 0
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_fault, i, row, build, args.timeout) for i, row in rows]
            for future in concurrent.futures.as_completed(futures):
                name, status, seconds, failed = future.result()
                print(f"{name:32s} {status:8s} {seconds:7.1f} s  {' '.join(failed)}", flush=True)
                if status == "FAIL":
                    caught += 1
                else:
                    missed += 1
        print(f"{caught} faults caught, {missed} missed")
        return 0 if missed == 0 else 1
    files = sorted(HERE.glob("*.sby"))
    if args.only:
        files = [f for f in files if f.stem in args.only or f.name in args.only]
    jobs = [(f, t) for f in files for t in tasks_of(f)]

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, f, t, build, args.timeout) for f, t in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, status, seconds, _ = future.result()
            print(f"{name:32s} {status:8s} {seconds:7.1f} s", flush=True)
            if status == "PASS":
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
