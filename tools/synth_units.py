#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

INSTANCE = re.compile(r"^\s*(acb_\w+)\s*#\((.*)\)\s*\\?(\S+)\s*\($")
PARAMETER = re.compile(r"\.(\w+)\((\d+)'s?([hdbo])([0-9a-fA-F_]+)\)")
RADIX = {"h": 16, "d": 10, "b": 2, "o": 8}


def instances(path):
    """Module, instance and parameters of every box instance with parameters."""
    found = []
    for line in Path(path).read_text().splitlines():
        match = INSTANCE.match(line)
        if match:
            params = [f"{name}={int(digits.replace('_', ''), RADIX[radix])}"
                      for name, _, radix, digits in PARAMETER.findall(match[2])]
            found.append((match[1], match[3], " ".join(params)))
    return found


def run(name, command, log, out, memory, extra_env=None):
    """Run one step under the memory cap, with its wall time and peak memory."""
    env = dict(os.environ, **(extra_env or {}))
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(["prlimit", f"--as={memory}", *command], stdout=handle,
                                   stderr=subprocess.STDOUT, env=env)
        _, status, usage = os.wait4(process.pid, 0)
    code = os.waitstatus_to_exitcode(status)
    step = {"code": code, "wall": time.time() - start,
            "memory": usage.ru_maxrss / 1e6, "cpu": usage.ru_utime + usage.ru_stime}
    with open(out / "steps.tsv", "a") as handle:
        handle.write(f"{name}\t{code}\t{step['wall']:.0f}\t{step['cpu']:.0f}\t{step['memory']:.2f}\n")
    return step


def results(folder):
    """Figures of report_results and the layout estimate of one run."""
    figures = {}
    path = folder / "results.rpt"
    if path.exists():
        for line in path.read_text().splitlines():
            match = re.match(r"(cells|registers|area|worst slack|total negative slack) (\S+)$", line)
            if match:
                figures[match[1]] = match[2]
    log = (folder / "synth.log").read_text() if (folder / "synth.log").exists() else ""
    note = re.search(r"FLOW-040\].*?the clock of \d+ ps is (missed by (\d+) ps|met[^;,]*)", log)
    if note:
        figures["estimate"] = f"-{note[2]}" if note[2] else "met"
    return figures


def number(text, scale=1):
    """A figure divided by the scale, to one decimal."""
    try:
        return f"{float(text) / scale:.1f}"
    except (TypeError, ValueError):
        return text or "-"


def worst_paths(path, units):
    """Slack, start, end and the unit instances passed of each path of a report."""
    lines = []
    text = path.read_text() if path.exists() else ""
    for block in text.split("Endpoint ")[1:]:
        head = re.match(r"(\S+), slack (\S+)\nStartpoint (\S+),", block)
        if not head:
            continue
        passed = []
        for pin in re.findall(r"\s(\S+)/\w+ -> \w+ \(", block):
            instance = next((unit for unit in units if pin.startswith(unit + ".")), "top level")
            if not passed or passed[-1] != instance:
                passed.append(instance)
        lines += [f"{head[2]}  from {head[3]}", f"  to {head[1]}", f"  through {' > '.join(passed)}"]
    return lines or ["no path in " + str(path)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--parts", nargs="*", default=[], help="parent.module")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--memory", type=int, required=True, help="address space cap per step, bytes")
    parser.add_argument("--unit-sdc", required=True)
    parser.add_argument("--top-sdc", required=True)
    parser.add_argument("--revision", required=True)
    args = parser.parse_args()
    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    (out / "steps.tsv").write_text("step\texit\twall s\tcpu s\tpeak GB\n")
    synth = ["gatesyn", "tools/synth.tcl"]
    threads = {"SYNTH_THREADS": "1"}

    # top level with the units as boxes, which also gives each unit's parameters
    top = out / "top"
    top.mkdir(exist_ok=True)
    top_step = run("top level", synth, top / "synth.log", out, args.memory,
                   {**threads, "SYNTH_TOP": "acb_top", "SYNTH_OUT": str(top), "SYNTH_PARAMS": "",
                    "SYNTH_SDC": args.top_sdc, "SYNTH_BOXES": " ".join(args.units)})
    if top_step["code"] != 0:
        sys.exit("synth: the top level failed, see " + str(top / "synth.log"))
    boxes = instances(top / "acb_top.v")
    jobs = dict.fromkeys(args.units + args.parts)
    for module, instance, params in boxes:
        if module in jobs and not jobs[module]:
            jobs[module] = (module, instance, params)

    # parts inside a unit, at the parameters of their first instance in it
    for part in args.parts:
        parent, module = part.split(".")
        folder = out / "units" / part
        folder.mkdir(parents=True, exist_ok=True)
        if not jobs.get(parent):
            continue
        command = ["gatesyn", "elab", "--top", parent, "--blackbox", module,
                   "-o", str(folder / "parent.sv"), "-f", os.environ["SYNTH_FILES"],
                   os.environ["SYNTH_BLACKBOXES"]]
        for param in jobs[parent][2].split():
            command += ["-G", param]
        step = run(f"{part} parameters", command, folder / "elab.log", out, args.memory)
        found = [box for box in instances(folder / "parent.sv") if box[0] == module] if step["code"] == 0 else []
        if found:
            jobs[part] = (module, f"{jobs[parent][1]}.{found[0][1]}", found[0][2])

    # every unit and part alone
    def unit(name):
        if not jobs[name]:
            return name, None
        module, _, params = jobs[name]
        folder = out / "units" / name
        folder.mkdir(parents=True, exist_ok=True)
        return name, run(name, synth, folder / "synth.log", out, args.memory,
                         {**threads, "SYNTH_TOP": module, "SYNTH_OUT": str(folder),
                          "SYNTH_PARAMS": params, "SYNTH_SDC": args.unit_sdc})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        steps = dict(pool.map(unit, args.units + args.parts))

    # joined netlist: the top level without box parameters, and each unit's netlist
    whole = out / "whole"
    whole.mkdir(exist_ok=True)
    netlist = re.sub(r"^(\s*acb_\w+)\s*#\(.*\)(\s*\\?\S+\s*\()$", r"\1\2",
                     (top / "acb_top.v").read_text(), flags=re.M)
    (whole / "acb_top.v").write_text(netlist)
    netlists = [str(whole / "acb_top.v")] + [str(out / "units" / u / f"{u}.v") for u in args.units]
    joined = None
    if all(steps[u] and steps[u]["code"] == 0 for u in args.units):
        joined = run("whole build", ["gatesyn", "tools/synth_join.tcl"], whole / "timing.log", out,
                     args.memory, {"SYNTH_NETLISTS": " ".join(netlists), "SYNTH_OUT": str(whole),
                                   "SYNTH_SDC": args.top_sdc})

    # table
    failed = []
    rows = [("Unit", "Instance", "Worst slack", "TNS (ns)", "Estimate", "Flops", "Cells", "Area",
             "Wall s", "Peak GB")]
    for name in args.units + args.parts:
        if not jobs[name]:
            failed.append(f"{name} (no instance)")
            rows.append((name, "no instance") + ("-",) * 8)
            continue
        module, instance, _ = jobs[name]
        figures = results(out / "units" / name)
        step = steps[name]
        slack = figures.get("worst slack", "-")
        if step["code"] != 0 or slack in ("-", "none"):
            failed.append(f"{name} (synthesis exit {step['code']}, worst slack {slack})")
        elif float(slack) < 0:
            failed.append(name)
        rows.append((name, instance, number(slack), number(figures.get("total negative slack"), 1e3),
                     figures.get("estimate", "-"), figures.get("registers", "-"),
                     figures.get("cells", "-"), number(figures.get("area")),
                     f"{step['wall']:.0f}", f"{step['memory']:.2f}"))
    glue = results(top)
    rows.append(("top level", "acb_top", "-", "-", "-", glue.get("registers", "-"),
                 glue.get("cells", "-"), number(glue.get("area")),
                 f"{top_step['wall']:.0f}", f"{top_step['memory']:.2f}"))
    widths = [max(len(str(row[i])) for row in rows) for i in range(len(rows[0]))]
    lines = [f"make synth on {args.revision}, slow corner (RVT SS), clock 1875 ps, times in ps, area in um2",
             "", "Units alone, 35% input and 75% output delay:", ""]
    lines += ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)) for row in rows]
    lines += ["", "Whole build, units joined under the top:", ""]
    if joined is None:
        lines.append("not timed, because a unit has no netlist")
        failed.append("whole build (not timed)")
    else:
        figures = results(whole)
        lines.append(f"worst slack {number(figures.get('worst slack'))}, total negative slack "
                     f"{number(figures.get('total negative slack'), 1e3)} ns, cells {figures.get('cells', '-')}, "
                     f"flops {figures.get('registers', '-')}, area {number(figures.get('area'))}, "
                     f"{joined['wall']:.0f} s, {joined['memory']:.2f} GB")
        lines += ["", "Three worst paths (paths.rpt):", ""] + worst_paths(whole / "paths.rpt", [box[1] for box in boxes])
        slack = figures.get("worst slack", "-")
        if joined["code"] != 0 or slack in ("-", "none"):
            failed.append(f"whole build (timing exit {joined['code']}, worst slack {slack})")
        elif float(slack) < 0:
            failed.append("whole build")
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    if failed:
        sys.exit("synth: failed: " + ", ".join(failed))


if __name__ == "__main__":
    main()
