#!/usr/bin/env python3
# Runs every test of the suite lists in parallel and prints one closing count.
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("BUILD", "build")
LOGS = os.path.join(ROOT, BUILD, "logs")
WALL_LIMIT_S = int(os.environ.get("TEST_WALL_LIMIT_S", "1200"))


def rows(path):
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                yield line.split()


def suite():
    tests = []
    for fields in rows("dv/tests/unit_tests.txt"):
        unit, seed = fields[0], fields[1]
        name = f"unit:{unit}:{seed}"
        tests.append((name, ["make", "--no-print-directory", "unit", f"U={unit}", f"SEED={seed}",
                             f"BUILD={BUILD}"]))
    for fields in rows("dv/tests/top_tests.txt"):
        test, cfg, seed = fields[0], fields[1], fields[2]
        start = [field for field in fields[3:] if field.startswith("START=")]
        plusargs = " ".join(field for field in fields[3:] if not field.startswith("START="))
        name = f"top:{cfg}:{test}:{seed}" + "".join(":" + field.lower() for field in start)
        tests.append((name, ["make", "--no-print-directory", "top-test", f"TEST={test}", f"CFG={cfg}",
                             f"SEED={seed}", f"PLUSARGS={plusargs}", f"BUILD={BUILD}"] + start))
    for fields in rows("dv/tests/checks.txt"):
        tests.append((f"check:{fields[0]}", fields[1:]))
    return tests


# known failing tests are listed in doc/known_issues.rst as: - Test ``name``: reason
def known_failures():
    names = set()
    with open(os.path.join(ROOT, "doc/known_issues.rst")) as handle:
        for line in handle:
            match = re.match(r"^- Test ``([^`]+)``", line)
            if match:
                names.add(match.group(1))
    return names


def run(test):
    name, command = test
    log = os.path.join(LOGS, re.sub(r"[^A-Za-z0-9_.-]", "_", name) + ".log")
    start = time.time()
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=WALL_LIMIT_S)
            status = result.returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nwall-clock limit of {WALL_LIMIT_S} s reached\n")
            status = -1
    return name, status, time.time() - start, log


def main():
    os.makedirs(LOGS, exist_ok=True)
    tests = suite()
    if not tests:
        print("no tests listed")
        return 1
    known = known_failures()
    jobs = int(os.environ.get("JOBS", os.cpu_count() or 2))
    passed, failed, unexpected = 0, 0, []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, status, seconds, log in pool.map(run, tests):
            if status == 0:
                passed += 1
                note = "  (listed as a known issue, now passing)" if name in known else ""
                print(f"PASS  {name}  {seconds:6.1f} s{note}", flush=True)
            else:
                failed += 1
                if name in known:
                    print(f"FAIL  {name}  {seconds:6.1f} s  known issue, see {os.path.relpath(log, ROOT)}",
                          flush=True)
                else:
                    unexpected.append(name)
                    print(f"FAIL  {name}  {seconds:6.1f} s  see {os.path.relpath(log, ROOT)}", flush=True)
    if unexpected:
        print("failures not listed as known issues: " + " ".join(unexpected))
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
