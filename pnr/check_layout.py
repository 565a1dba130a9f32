#!/usr/bin/env python3
"""Check a finished layout and print its figures as one row.

The layout passes when every signal net is routed, the router reports no DRC
violation, setup and hold slack are not negative at every corner, and the
constraints in force at sign-off hold the clock period, separate minimum and
maximum delays on every port and no path exception but maximum delays from
ports to ports.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK = "clk_i"
PERIOD = 1875.0
SIGNOFF_KEYS = ("nets", "unrouted", "instances", "core_area", "cell_area", "utilization")
CRASH = re.compile(r"Segmentation fault|core dumped|Aborted|Traceback|terminate called|Signal \d+ received")
NUMBER = r"(-?\d+(?:\.\d+)?(?:e[-+]?\d+)?|INF|-INF)"
# the budget of a same-cycle exchange, from ports to ports only
PORT = r"\[get_ports (?:\{[^}]*\}|[^\s\]]+)\]"
PORTS = rf"(?:{PORT}|\[list(?: {PORT})+\])"
PORT_TO_PORT = re.compile(rf"^set_max_delay(?: {NUMBER} -from {PORTS} -to {PORTS}| -from {PORTS} -to {PORTS} {NUMBER})$")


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


def netlist_ports(path, module):
    if not path.is_file():
        raise LayoutError(f"{path}: missing")
    text = path.read_text()
    match = re.search(rf"^module\s+{module}\b(.*?)^endmodule", text, re.MULTILINE | re.DOTALL)
    if not match:
        raise LayoutError(f"{path}: no module {module}")
    ports = {"input": set(), "output": set()}
    for direction, msb, lsb, names in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);", match.group(1), re.MULTILINE):
        for name in names.replace(",", " ").split():
            name = name.lstrip("\\")
            if msb:
                low, high = sorted((int(msb), int(lsb)))
                ports[direction].update(f"{name}[{bit}]" for bit in range(low, high + 1))
            else:
                ports[direction].add(name)
    if not ports["input"] or not ports["output"]:
        raise LayoutError(f"{path}: no ports of {module}")
    return ports


def check_constraints(path, ports):
    if not path.is_file():
        raise LayoutError(f"{path}: missing")
    statements = path.read_text().replace("\\\n", " ").splitlines()
    delays = {(kind, bound): set() for kind in ("input", "output") for bound in ("min", "max")}
    period = None
    problems = []
    for statement in statements:
        words = statement.split()
        if not words:
            continue
        if words[0] == "create_clock":
            match = re.search(r"-period\s+" + NUMBER, statement)
            if CLOCK in statement and match:
                period = float(match.group(1))
        elif words[0] in ("set_input_delay", "set_output_delay"):
            kind = words[0].split("_")[1]
            bounds = [bound for bound in ("min", "max") if f"-{bound}" in words] or ["min", "max"]
            if len(bounds) != 1:
                problems.append(f"{kind} delay without -min or -max: {statement.strip()[:80]}")
            names = [braced or bare for braced, bare in
                     re.findall(r"get_ports\s+(?:\{([^}]*)\}|([^\s\]]+))", statement)]
            if not names:
                raise LayoutError(f"{path}: unparsed line: {statement.strip()}")
            for bound in bounds:
                for name in names:
                    delays[(kind, bound)].update(name.split())
        elif words[0] == "set_max_delay" and PORT_TO_PORT.search(" ".join(words)):
            continue
        elif words[0] in ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay"):
            problems.append(f"exception left at sign-off: {statement.strip()[:80]}")
    if period is None:
        raise LayoutError(f"{path}: no period of {CLOCK}")
    if period != PERIOD:
        problems.append(f"{CLOCK} period {period} ps, expected {PERIOD}")
    for kind in ("input", "output"):
        expected = ports[kind] - {CLOCK}
        for bound in ("min", "max"):
            missing = sorted(expected - delays[(kind, bound)])
            if missing:
                problems.append(f"{len(missing)} {kind}s without a {bound} delay, first {missing[0]}")
    return problems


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
    parser.add_argument("--top", required=True, help="module name of the unit")
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--logs", required=True, type=Path)
    parser.add_argument("--results", required=True, type=Path)
    parser.add_argument("--summary", type=Path, help="file the row is appended to")
    args = parser.parse_args()

    try:
        check_logs(args.logs)
        corners, figures = parse_signoff(args.reports / "6_signoff.rpt")
        drc = count_drc(args.reports, args.logs)
        ports = netlist_ports(args.results / "6_final.v", args.top)
        failures = check_constraints(args.reports / "6_signoff.sdc", ports)
    except LayoutError as error:
        print(f"{args.unit}: {error}", file=sys.stderr)
        return 1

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
