#!/usr/bin/env python3
# =============================================================================
# layout_check.py : pass rule of the routed layouts
# =============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
COUNTS = ("signal_nets", "unrouted_nets", "cells", "macros")
AREAS = ("area", "core_area")


def read_signoff(path):
    """Parse 6_signoff.rpt, refusing any line that is not understood."""
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key in COUNTS and len(words) == 2 and words[1].isdigit():
            figures[key] = int(words[1])
        elif key in AREAS and len(words) == 2 and re.fullmatch(r"[0-9.]+", words[1]):
            figures[key] = float(words[1])
        elif key in CHECKS and len(words) == 5 and words[1] in CORNERS:
            try:
                slack = float(words[2])
            except ValueError:
                raise ValueError(f"{path}:{number}: no slack: {line}")
            figures[(key, words[1])] = (slack, words[3], words[4])
        elif (key == "violations" and len(words) == 4 and words[1] in CHECKS
              and words[2] in CORNERS and words[3].isdigit()):
            figures[("violations", words[1], words[2])] = int(words[3])
        elif (key == "path" and len(words) == 6 and words[1] in CHECKS
              and words[2] in CORNERS and re.fullmatch(r"-?[0-9.]+", words[3])):
            figures.setdefault(("paths", words[1], words[2]), []).append(
                (float(words[3]), words[4], words[5]))
        else:
            raise ValueError(f"{path}:{number}: unparsed: {line}")
    missing = [key for key in COUNTS + AREAS if key not in figures]
    missing += [f"{check} {corner}" for check in CHECKS for corner in CORNERS
                if (check, corner) not in figures]
    missing += [f"violations {check} {corner}" for check in CHECKS for corner in CORNERS
                if ("violations", check, corner) not in figures]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    return figures


def count_violations(path):
    """Count the router's DRC violations in its final report."""
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ValueError(f"{path}:{number}: unparsed: {line}")
    return count


def check_unit(build, unit):
    base = Path(build) / unit
    reports = base / "reports" / "asap7" / unit / "base"
    results = base / "results" / "asap7" / unit / "base"
    problems = []

    seconds = "?"
    if (base / "layout.seconds").is_file():
        seconds = (base / "layout.seconds").read_text().strip()
    status_file = base / "layout.status"
    if not status_file.is_file():
        problems.append("flow did not run")
    elif status_file.read_text().strip() != "0":
        problems.append(f"flow exited with {status_file.read_text().strip()}")
    if not (results / "6_final.v").is_file():
        problems.append("no routed netlist")

    drc = None
    drc_file = reports / "5_route_drc.rpt"
    if drc_file.is_file():
        try:
            drc = count_violations(drc_file)
        except ValueError as error:
            problems.append(str(error))
        if drc:
            problems.append(f"{drc} DRC violations")
    else:
        problems.append("no DRC report")

    figures = None
    signoff_file = reports / "6_signoff.rpt"
    if signoff_file.is_file():
        try:
            figures = read_signoff(signoff_file)
        except ValueError as error:
            problems.append(str(error))
    else:
        problems.append("no sign-off report")

    columns = [unit]
    if figures:
        if figures["unrouted_nets"]:
            problems.append(f"{figures['unrouted_nets']} unrouted nets")
        if figures["signal_nets"] == 0:
            problems.append("no signal nets")
        columns.append(f"unrouted {figures['unrouted_nets']}")
        columns.append(f"drc {drc if drc is not None else '?'}")
        for corner in CORNERS:
            for check in CHECKS:
                slack, start, end = figures[(check, corner)]
                columns.append(f"{check} {corner} {slack:+.1f} ps")
                if slack < 0:
                    count = figures[("violations", check, corner)]
                    problems.append(f"{check} {corner}: {count} failing endpoints, worst")
                    for path in figures.get(("paths", check, corner), []):
                        problems.append(f"  {path[0]:+.1f} ps from {path[1]} to {path[2]}")
        columns.append(f"cells {figures['cells']}")
        columns.append(f"macros {figures['macros']}")
        columns.append(f"area {figures['area']:.0f} um2")
    columns.append(f"{seconds} s")
    verdict = "PASS" if not problems else "FAIL"
    print(f"{verdict} " + ", ".join(columns))
    for problem in problems:
        print(f"    {problem}")
    return not problems


def main():
    if len(sys.argv) < 3:
        print("usage: layout_check.py BUILD UNIT...")
        return 2
    build = sys.argv[1]
    results = [check_unit(build, unit) for unit in sys.argv[2:]]
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
