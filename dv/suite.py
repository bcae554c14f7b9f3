import os
import re
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("BUILD", "build")


def cores():
    """Cores this process may use: its CPU affinity, capped by a cgroup CPU quota when one is set."""
    count = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 2
    try:
        quota, period = open("/sys/fs/cgroup/cpu.max").read().split()
        if quota != "max":
            count = min(count, max(1, int(quota) // int(period)))
    except (OSError, ValueError):
        pass
    return count


JOBS = int(os.environ.get("JOBS", cores()))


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


def seconds_path(build=BUILD):
    return os.path.join(ROOT, build, "logs", "seconds.txt")


def last_seconds(build=BUILD):
    """Wall time of each run in the last make test of the build folder, by name."""
    try:
        with open(seconds_path(build)) as handle:
            return {name: float(value) for name, value in (line.split() for line in handle if line.strip())}
    except (OSError, ValueError):
        return {}


def longest_first(names, seconds):
    """Names ordered by their last time, longest first. Runs without a time go ahead, because a new run
    may be long. Among them top-level runs go ahead of the unit runs and checks, which take seconds and
    fill the cores at the end, and two-slice runs go ahead of the one-slice ones."""
    def key(name):
        if name in seconds:
            return (1, -seconds[name])
        return (0, not name.startswith("top:"), not name.startswith("top:payload_x2:"))
    return sorted(names, key=key)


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
