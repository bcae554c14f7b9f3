import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "tools"))
from sim_log import REPORT, RUNTIME  # noqa: E402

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


# KNOWN ISSUES
# An entry names the run and the pattern of the failure it excuses, and reads on to its reason.
ENTRY = re.compile(r"^(Test|Coverage run) ``([^`]+)``(?: fails with ``(.+?)``)?:\s", re.S)


def known_failures(step):
    """Pattern of the listed failure of each run that doc/known_issues.rst excuses in a step, "test" or
    "coverage", by name, and the entries that cannot be read. A Test entry holds in both steps and a Coverage
    run entry in the coverage step alone."""
    with open(os.path.join(ROOT, "doc/known_issues.rst")) as handle:
        items = re.split(r"^- ", handle.read(), flags=re.M)[1:]
    known, problems = {}, []
    for item in items:
        text = " ".join(re.split(r"\n\n", item, maxsplit=1)[0].split())
        entry = ENTRY.match(text + " ")
        if not entry:
            if re.match(r"(Test|Coverage run) ``", text):
                problems.append(f"doc/known_issues.rst: cannot read the entry '{text[:80]}'")
            continue
        kind, name, pattern = entry.groups()
        if not pattern:
            problems.append(f"doc/known_issues.rst: the entry of {name} gives no pattern of its failure")
            continue
        try:
            pattern = re.compile(pattern)
        except re.error as error:
            problems.append(f"doc/known_issues.rst: the pattern of {name} is no regular expression: {error}")
            continue
        if kind == "Coverage run" and step != "coverage":
            continue
        if name in known:
            problems.append(f"doc/known_issues.rst: {name} is listed twice for {step}")
        known[name] = pattern
    return known, problems


# FAILURE LINES OF A LOG
# A report line's last group is its message. Notes are lines that only go with a failure found elsewhere.
VERDICT = re.compile(r"^TEST \S+ FAIL \((\d+) testbench errors, (\d+) monitor errors, (\d+) errors reported by "
                     r"the simulator\)$")
VERDICT_REPORT = re.compile(r"^test \S+ failed$")
MAKE_EXIT = re.compile(r"^make(\[\d+\])?: \*\*\* \[[^]]*\] Error \d+$")
ALARM = re.compile(r"\bFAIL(ED|URE)?\b|(?i:\b(error|fatal|watchdog|abort(ed|ing)?|segmentation fault|core dumped|"
                   r"killed|traceback|wall-clock limit)\b)")
SIMULATOR_REPORTS = (REPORT,)
SIMULATOR_NOTES = (RUNTIME, MAKE_EXIT)


def shorten(line, width=160):
    return line if len(line) <= width else line[:width] + " ..."


def unlisted_failure(text, status, pattern, reports=SIMULATOR_REPORTS, notes=SIMULATOR_NOTES):
    """Why a failed run of a listed test is not its listed failure, or "" when it is. The run must have ended
    with a nonzero status, and every failure line of its log must be a report whose message the pattern
    matches, with at least one such report. A line that looks like a failure in any other form counts as an
    unlisted failure."""
    if status is None:
        return "wall-clock time-out"
    if status == 0:
        return "the run did not end by failing (exit 0)"
    if status < 0:
        return f"stopped by signal {-status}"
    listed, verdicts = 0, []
    for line in text.splitlines():
        line = line.rstrip()
        if any(note.match(line) for note in notes):
            continue
        report = next(filter(None, (form.match(line) for form in reports)), None)
        if report and VERDICT_REPORT.match(report.groups()[-1]):
            continue
        if report:
            if not pattern.search(report.groups()[-1]):
                return f"unlisted failure: {shorten(line)}"
            listed += 1
        elif VERDICT.match(line):
            verdicts.append(line)
        elif ALARM.search(line):
            return f"unclassified failure line: {shorten(line)}"
    if not listed:
        return f"exit {status} without a report of the listed failure"

    # the testbench's own count catches an error whose report line was lost
    for line in verdicts:
        bench, monitor, simulator = map(int, VERDICT.match(line).groups())
        if monitor or bench != listed or simulator != listed:
            return f"{listed} listed reports, against the end-of-test line: {shorten(line)}"
    return ""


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
