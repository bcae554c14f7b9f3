#!/usr/bin/env python3
import concurrent.futures
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from suite import (BUILD, JOBS, ROOT, known_failures, last_seconds, log_path, longest_first, run,  # noqa: E402
                   seconds_path, tests, unlisted_failure)

WALL_LIMIT_S = int(os.environ.get("TEST_WALL_LIMIT_S", "1200"))


def main():
    logs = os.path.join(ROOT, BUILD, "logs")
    os.makedirs(logs, exist_ok=True)
    suite, (known, problems) = tests(long_list="--long" in sys.argv[1:]), known_failures("test")
    if not suite:
        print("no tests listed")
        return 1

    # longest runs first, so that no long run starts when the others are nearly done
    seconds = last_seconds()
    commands = dict(suite)
    suite = [(name, commands[name]) for name in longest_first(commands, seconds)]

    def one(test):
        start = time.time()
        return test[0], run(test[1], log_path(logs, test[0]), WALL_LIMIT_S), time.time() - start

    passed, unexpected = 0, []
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        for name, status, taken in pool.map(one, suite):
            seconds[name] = taken
            log = log_path(logs, name)
            if status == 0:
                passed += 1
                note = "  (listed as a known issue, now passing)" if name in known else ""
            elif name not in known:
                unexpected.append(name)
                note = f"  see {os.path.relpath(log, ROOT)}"
            else:
                why = unlisted_failure(open(log, errors="replace").read(), status, known[name])
                unexpected += [name] if why else []
                note = (f"  listed as a known issue, but {why}," if why else "  known issue,") + \
                    f" see {os.path.relpath(log, ROOT)}"
            print(f"{'PASS' if status == 0 else 'FAIL'}  {name}  {taken:6.1f} s{note}", flush=True)
    with open(seconds_path(), "w") as handle:
        handle.writelines(f"{name} {value:.1f}\n" for name, value in sorted(seconds.items()))
    for problem in problems:
        print(problem)
    if unexpected:
        print("failures not excused as known issues: " + " ".join(unexpected))
    print(f"{passed} passed, {len(suite) - passed} failed")
    return 1 if unexpected or problems else 0


if __name__ == "__main__":
    sys.exit(main())
