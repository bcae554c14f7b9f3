import os
import re
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("BUILD", "build")
JOBS = int(os.environ.get("JOBS", os.cpu_count() or 2))


def rows(path):
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                yield fields


def tests(build=BUILD, long_list=False):
    """Name and make command of every test in the suite lists, or of the long list alone."""
    make = ["make", "--no-print-directory"]
    result = [] if long_list else \
        [(f"unit:{unit}:{seed}", make + ["unit", f"U={unit}", f"SEED={seed}", f"BUILD={build}"])
         for unit, seed, *_ in rows("dv/tests/unit_tests.txt")]
    top_list = "dv/tests/top_tests_long.txt" if long_list else "dv/tests/top_tests.txt"
    for test, cfg, seed, *extra in rows(top_list):
        start = [field for field in extra if field.startswith("START=")]
        plusargs = " ".join(field for field in extra if field not in start)
        name = f"top:{cfg}:{test}:{seed}" + "".join(":" + field.lower() for field in start)
        result.append((name, make + ["top-test", f"TEST={test}", f"CFG={cfg}", f"SEED={seed}",
                                     f"PLUSARGS={plusargs}", f"BUILD={build}"] + start))
    if not long_list:
        result += [(f"check:{name}", command) for name, *command in rows("dv/tests/checks.txt")]
    return result


def known_failures():
    """Names of the runs listed in doc/known_issues.rst as: - Test ``name``: reason"""
    with open(os.path.join(ROOT, "doc/known_issues.rst")) as handle:
        return set(re.findall(r"^- Test ``([^`]+)``", handle.read(), re.M))


def log_path(folder, name):
    return os.path.join(folder, re.sub(r"[^A-Za-z0-9_.-]", "_", name) + ".log")


def run(command, log, limit, cwd=ROOT):
    """Exit status of a command whose output goes to log, or None past its wall-clock limit."""
    with open(log, "w") as handle:
        try:
            return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=limit).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nwall-clock limit of {limit} s reached\n")
            return None
