#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
COUNTS = ("signal_nets", "unrouted_nets", "cells")
AREAS = ("cell_area_um2", "macro_area_um2", "utilization", "cell_utilization")
SIZES = ("die_um", "core_um")


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text()


def signoff_figures(text):
    figures = {}
    for number, line in enumerate(text.splitlines(), 1):
        fields = line.split()
        try:
            if fields[0] == "corner" and len(fields) == 4:
                figures[(fields[1], fields[2])] = float(fields[3])
            elif fields[0] in COUNTS and len(fields) == 2:
                figures[fields[0]] = int(fields[1])
            elif fields[0] in AREAS and len(fields) == 2:
                figures[fields[0]] = float(fields[1])
            elif fields[0] in SIZES and len(fields) == 3:
                figures[fields[0]] = (float(fields[1]), float(fields[2]))
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise CheckError(f"sign-off report line {number} not understood: {line!r}")
    for corner in CORNERS:
        for figure in ("setup_wns", "hold_wns"):
            if (corner, figure) not in figures:
                raise CheckError(f"sign-off report has no {figure} at the {corner} corner")
    for key in COUNTS + AREAS + SIZES:
        if key not in figures:
            raise CheckError(f"sign-off report has no {key}")
    return figures


# The router's last iteration count, and the markers of its DRC report where it wrote one
def router_violations(log_text, drc_path):
    counts = re.findall(r"Number of violations\s*=\s*(\d+)", log_text)
    if not counts:
        raise CheckError("route log holds no violation count")
    count = int(counts[-1])
    if drc_path.is_file():
        markers = sum(1 for line in drc_path.read_text().splitlines() if line.startswith("violation type"))
        count = max(count, markers)
    return count


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check.py WORK_FOLDER DESIGN")
    work = Path(sys.argv[1])
    design = sys.argv[2]
    stage = Path("ihp-sg13g2") / design / "base"
    reports = work / "reports" / stage
    logs = work / "logs" / stage

    try:
        signoff = signoff_figures(read(reports / "6_signoff.rpt"))
        violations = router_violations(read(logs / "5_2_route.log"), reports / "5_route_drc.rpt")
    except CheckError as error:
        print(f"{design}: FAIL, {error}")
        return 1

    lines = [
        f"design {design}",
        "die_um {:.2f} x {:.2f}".format(*signoff["die_um"]),
        "core_um {:.2f} x {:.2f}".format(*signoff["core_um"]),
        f"cells {signoff['cells']}",
        f"cell_area_um2 {signoff['cell_area_um2']:.0f}",
        f"macro_area_um2 {signoff['macro_area_um2']:.0f}",
        f"utilization_percent {100 * signoff['utilization']:.1f}",
        f"cell_utilization_percent {100 * signoff['cell_utilization']:.1f}",
        f"signal_nets {signoff['signal_nets']}",
        f"unrouted_nets {signoff['unrouted_nets']}",
        f"router_drc {violations}",
    ]
    for corner in CORNERS:
        lines.append(f"setup_wns_{corner}_ns {signoff[(corner, 'setup_wns')]:.3f}")
        lines.append(f"hold_wns_{corner}_ns {signoff[(corner, 'hold_wns')]:.3f}")

    failures = []
    if signoff["unrouted_nets"] != 0:
        failures.append(f"{signoff['unrouted_nets']} nets not routed")
    if violations != 0:
        failures.append(f"{violations} router DRC violations")
    for corner in CORNERS:
        for figure in ("setup_wns", "hold_wns"):
            if signoff[(corner, figure)] < 0:
                failures.append(f"{figure} {signoff[(corner, figure)]:.3f} ns at the {corner} corner")

    lines.append("result " + ("FAIL" if failures else "PASS"))
    (work / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    for failure in failures:
        print(f"{design}: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
