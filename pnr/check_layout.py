#!/usr/bin/env python3
"""Check a finished layout and print its figures as one row.

The layout passes when every signal net is routed, the router reports no DRC
violation, and setup and hold slack are not negative at every corner.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK = "clk_i"
SIGNOFF_KEYS = ("nets", "unrouted", "instances", "core_area", "cell_area", "utilization")
CRASH = re.compile(r"Segmentation fault|core dumped|Aborted|Traceback|terminate called|Signal \d+ received")
NUMBER = r"(-?\d+(?:\.\d+)?(?:e[-+]?\d+)?|INF|-INF)"


class LayoutError(Exception):
    pass


def parse_signoff(path):
    if not path.is_file():
        raise LayoutError(f"{path}: missing")
    slacks = {}
    figures = {}
    check = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or re.fullmatch(r"Group\s+Slack|-+", line):
            continue
        match = re.fullmatch(r"corner (\w+) (setup|hold)", line)
        if match:
            check = slacks.setdefault((match.group(1), match.group(2)), {})
            continue
        match = re.fullmatch(r"(\S+)\s+" + NUMBER, line)
        if match and check is not None and match.group(1) not in SIGNOFF_KEYS:
            check[match.group(1)] = float(match.group(2))
            continue
        match = re.fullmatch(r"(\w+) " + NUMBER, line)
        if match and match.group(1) in SIGNOFF_KEYS:
            figures[match.group(1)] = float(match.group(2))
            check = None
            continue
        raise LayoutError(f"{path}:{number}: unparsed line: {line}")

    corners = {}
    for name in CORNERS:
        corners[name] = {}
        for key in ("setup", "hold"):
            groups = slacks.get((name, key))
            if not groups or CLOCK not in groups:
                raise LayoutError(f"{path}: no {key} slack of {CLOCK} at corner {name}")
            corners[name][key] = min(groups.values())
    for key in SIGNOFF_KEYS:
        if key not in figures:
            raise LayoutError(f"{path}: no {key}")
    return corners, figures


def count_drc(reports, logs):
    report = reports / "5_route_drc.rpt"
    if not report.is_file():
        raise LayoutError(f"{report}: missing")
    listed = len(re.findall(r"^\s*violation type:", report.read_text(), re.MULTILINE))
    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        raise LayoutError(f"{route_log}: missing")
    counts = re.findall(r"Number of violations = (\d+)\.", route_log.read_text(errors="replace"))
    if not counts:
        raise LayoutError(f"{route_log}: no violation count")
    if int(counts[-1]) != listed:
        raise LayoutError(f"{report}: {listed} violations listed, the router counted {counts[-1]}")
    return listed


def check_logs(log_dir):
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise LayoutError(f"{log_dir}: no logs")
    for log in logs:
        for number, line in enumerate(log.read_text(errors="replace").splitlines(), 1):
            if CRASH.search(line) or line.startswith("[ERROR"):
                raise LayoutError(f"{log}:{number}: {line.strip()}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--logs", required=True, type=Path)
    parser.add_argument("--results", required=True, type=Path)
    parser.add_argument("--summary", type=Path, help="file the row is appended to")
    args = parser.parse_args()

    try:
        check_logs(args.logs)
        corners, figures = parse_signoff(args.reports / "6_signoff.rpt")
        drc = count_drc(args.reports, args.logs)
        if not (args.results / "6_final.v").is_file():
            raise LayoutError(f"{args.results}: no routed netlist")
    except LayoutError as error:
        print(f"{args.unit}: {error}", file=sys.stderr)
        return 1

    failures = []
    for name in CORNERS:
        for key in ("setup", "hold"):
            if corners[name][key] < 0:
                failures.append(f"{key} slack {corners[name][key]} ps at {name}")
    if figures["unrouted"] > 0:
        failures.append(f"{int(figures['unrouted'])} unrouted nets")
    if drc > 0:
        failures.append(f"{drc} DRC violations")

    row = [args.unit]
    for name in CORNERS:
        row += [f"{corners[name]['setup']:.1f}", f"{corners[name]['hold']:.1f}"]
    row += [str(drc), f"{figures['cell_area']:.1f}", f"{figures['core_area']:.1f}",
            f"{figures['utilization']:.1f}", "pass" if not failures else "fail"]
    print("\t".join(row))
    if args.summary:
        with args.summary.open("a") as summary:
            summary.write("\t".join(row) + "\n")

    for failure in failures:
        print(f"{args.unit}: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
