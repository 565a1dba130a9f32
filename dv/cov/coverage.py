#!/usr/bin/env python3
"""Line, branch and cover-point coverage of rtl/ over the ci suite, built and run with Verilator."""
import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
RTL_LISTS = ["rtl/models.f", "rtl/acb_top.f"]
EXCLUDED_DIRS = ("rtl/common/models/",)
SHORT = {"NUM_SOCKETS": "n", "HT_DEPTH": "h", "RT_DEPTH": "r", "SF_ENTRIES": "sf", "SF_WAYS": "w"}
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--coverage-line", "--coverage-user", "+define+ACB_COVERAGE",
    "--x-initial", "unique", "--x-assign", "fast", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--output-split", "50000", "--output-split-cfuncs", "5000",
]

# The top level is built without its concurrent assertions and its C++ is compiled at -O0, to cut a
# compile that took more than an hour. The simulator's runs of make test check the assertions.
TOP_FLAGS = ["--no-assert"]
UNIT_FLAGS = ["--assert"]
TOP_OPT = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
UNIT_OPT = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# The top level runs at the least sizes of each socket count. Four sockets elaborate every module
# and generate branch, and the ci rows at two and three sockets hit cover points of their own.
LEAST = ("-GHT_DEPTH=64", "-GRT_DEPTH=64", "-GSF_ENTRIES=1024", "-GSF_WAYS=4")
TOP_SETS = {tuple(sorted(LEAST + (f"-GNUM_SOCKETS={count}",))) for count in (2, 3, 4)}

Run = collections.namedtuple("Run", "name build seed plusargs random_start")
Build = collections.namedtuple("Build", "name top lists params")


def short(params):
    parts = []
    for word in params:
        key, _, value = word[2:].partition("=")
        parts.append(SHORT.get(key, key.lower()) + value)
    return "_".join(parts)


def read_unit_list(path, suites, builds, runs):
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        if len(words) < 5:
            sys.exit(f"{path}:{number}: expected name suite top filelists seed [args]")
        name, suite, top, lists, seed, *extra = words
        if suite not in suites:
            continue
        params = sorted(word for word in extra if word.startswith("-G"))
        plusargs = [word for word in extra if not word.startswith("-G")]
        build = Build(f"{top}_{short(params)}" if params else top, top, tuple(lists.split(",")), tuple(params))
        builds.setdefault(build.name, build)
        runs.append(Run(name, build.name, seed, plusargs, False))


def read_top_list(path, suites, builds, runs, sets, skipped):
    names = {"extended": "ext"}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        cells = [cell.strip() for cell in line.split("|")]
        if len(cells) != 6:
            sys.exit(f"{path}:{number}: expected six cells")
        name, params, plusargs, seed, suite, start = cells
        if names.get(suite, suite) not in suites:
            continue
        params = params.split()
        plusargs = [] if plusargs == "-" else plusargs.split()
        if sets and tuple(sorted(params)) not in sets:
            skipped.append(f"top_{name}_{short(params)}_s{seed}")
            continue
        build = Build(f"tb_top_{short(params)}", "tb_top", ("dv/tests/tb_top.f",), tuple(params))
        builds.setdefault(build.name, build)
        runs.append(Run(f"top_{name}_{short(params)}_s{seed}", build.name, seed,
                        plusargs + [f"+TEST={name}", f"+SEED={seed}"], start == "random"))


def build_one(build, folder, make_jobs, log, reuse):
    folder.mkdir(parents=True, exist_ok=True)
    binary = folder / "obj" / f"V{build.top}"
    if reuse and binary.exists():
        log(f"{'reused':14s} {build.name}")
        return True, 0.0
    top = build.top == "tb_top"
    command = ["verilator"] + VERILATOR_FLAGS + (TOP_FLAGS if top else UNIT_FLAGS)
    command += ["--top-module", build.top, "--Mdir", str(folder / "obj")]
    command += list(build.params)
    for item in RTL_LISTS + list(build.lists):
        command += ["-f", item]

    # the C++ is compiled after Verilator has exited, because both at once ran the machine out of memory
    compile_command = ["make", "-C", str(folder / "obj"), "-f", f"V{build.top}.mk", "-j", str(make_jobs)]
    compile_command += (TOP_OPT if top else UNIT_OPT) + [f"V{build.top}"]
    start = time.time()
    with open(folder / "build.log", "w") as out:
        code = 0
        for step in (command, compile_command):
            out.write(" ".join(step) + "\n")
            out.flush()
            code = subprocess.run(step, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT).returncode
            if code != 0:
                break
    seconds = time.time() - start
    ok = code == 0 and binary.exists()
    log(f"{'built' if ok else 'BUILD FAILED':14s} {build.name} ({seconds:.0f} s)")
    return ok, seconds


def run_one(run, build, folder, timeout, log):
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    if data.exists():
        data.unlink()
    command = [str(folder.parent.parent / "builds" / build.name / "obj" / f"V{build.top}")]
    command += run.plusargs + [f"+verilator+seed+{run.seed}", f"+verilator+coverage+file+{data}"]
    if run.random_start:
        command.append("+verilator+rand+reset+2")
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout.decode(errors="replace") if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    seconds = time.time() - start
    (folder / "sim.log").write_text(" ".join(command) + "\n" + output)
    ok = code == 0 and data.exists() and any(line.startswith("PASS") for line in output.splitlines())
    log(f"{'pass' if ok else 'FAIL':14s} {run.name} ({seconds:.0f} s)")
    if not ok:
        log("\n".join("    " + line for line in output.strip().splitlines()[-10:]))
    return ok, seconds


def read_points(path):
    """Points of a Verilator coverage file as (fields, count)."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = pattern.match(line)
        if not match:
            sys.exit(f"{path}:{number}: not a coverage point")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def rtl_files():
    files = []
    for name in RTL_LISTS:
        for line in (ROOT / name).read_text().splitlines():
            line = line.split("//", 1)[0].strip()
            if line.startswith("rtl/") and not line.startswith(EXCLUDED_DIRS):
                files.append(line)
    return files


def line_set(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    if not path.exists():
        sys.exit(f"{path}: no such exclusion list")
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}:{number}: an exclusion needs its reason")
        file, _, lines = where.partition(":")
        first, _, last = lines.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            sys.exit(f"{path}:{number}: expected FILE:LINE or FILE:FIRST-LAST")
        if not (ROOT / file).is_file():
            sys.exit(f"{path}:{number}: no such file {file}")
        rules.append((file, int(first), int(last or first), reason.strip()))
    return rules


def excluded(rules, file, line, used):
    for rule in rules:
        if file == rule[0] and rule[1] <= line <= rule[2]:
            used.add(rule)
            return True
    return False


def ranges(numbers):
    groups = []
    for number in sorted(numbers):
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return [f"{first}" if first == last else f"{first}-{last}" for first, last in groups]


def summarize(points, rules, report):
    lines = {}
    branches = {}
    bins = {}
    used = set()
    for fields, count in points:
        kind = fields.get("t", "")
        file = fields.get("f", "")

        # ignore, illegal and default bins need no hit
        if kind == "covergroup":
            if fields.get("bin_type"):
                continue
            key = (fields.get("page", "").partition("/")[2], fields.get("h", ""))
            bins[key] = bins.get(key, 0) + count
            continue
        if not file.startswith("rtl/") or file.startswith(EXCLUDED_DIRS):
            continue

        # instances and parameter sets of one module fold into one point
        if kind == "branch":
            line = int(fields.get("l", "0"))
            if excluded(rules, file, line, used):
                continue
            key = (file, line, fields.get("n", ""), fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count
        if kind in ("line", "branch"):
            for line in line_set(fields.get("S", "")):
                if not excluded(rules, file, line, used):
                    lines[(file, line)] = lines.get((file, line), 0) + count

    line_hit = sum(1 for count in lines.values() if count)
    branch_hit = sum(1 for count in branches.values() if count)
    bin_hit = sum(1 for count in bins.values() if count)
    missed = collections.defaultdict(list)
    for (file, line), count in lines.items():
        if not count:
            missed[file].append(line)
    with open(report, "w") as out:
        out.write("lines and branches covered per file\n")
        for file in sorted({file for file, _ in lines}):
            mine = [count for (name, _), count in lines.items() if name == file]
            forks = [count for (name, *_), count in branches.items() if name == file]
            line_pair = (sum(1 for count in mine if count), len(mine))
            branch_pair = (sum(1 for count in forks if count), len(forks))
            out.write(f"  {file}: lines {line_pair[0]} of {line_pair[1]} ({percent(line_pair):.1f}%), "
                      f"branches {branch_pair[0]} of {branch_pair[1]} ({percent(branch_pair):.1f}%)\n")
        out.write("uncovered lines\n")
        for file in sorted(missed):
            out.write(f"  {file}: {', '.join(ranges(missed[file]))}\n")
        out.write("uncovered branches\n")
        for file, line, column, outcome in sorted(key for key, count in branches.items() if not count):
            out.write(f"  {file}:{line} column {column} {outcome}\n")
        out.write("cover bins\n")
        for (group, name), count in sorted(bins.items()):
            out.write(f"  {count:10d} {group} {name}\n")
    stale = [rule for rule in rules if rule not in used]
    seen = {file for file, _ in lines}
    return (line_hit, len(lines)), (branch_hit, len(branches)), (bin_hit, len(bins)), bins, stale, seen


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/test_list.txt")
    parser.add_argument("--top-list", default="dv/tests/test_list.txt")
    parser.add_argument("--suites", default="ci")
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--jobs", type=int, default=3, help="runs at once")
    parser.add_argument("--compile-jobs", type=int, default=3, help="C++ compile jobs of a top-level build")
    parser.add_argument("--all-sets", action="store_true", help="top-level runs at every parameter set of the list")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--only", default="", help="comma-separated run names")
    parser.add_argument("--exclusions", default="dv/cov/exclusions")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--print", action="store_true")
    parser.add_argument("--report-only", action="store_true", help="merge the runs already in the build folder")
    parser.add_argument("--reuse", action="store_true", help="keep builds whose binary exists")
    args = parser.parse_args()

    suites = args.suites.split(",")
    builds, runs = {}, []
    read_unit_list(ROOT / args.list, suites, builds, runs)
    skipped = []
    read_top_list(ROOT / args.top_list, suites, builds, runs, None if args.all_sets else TOP_SETS, skipped)
    if args.only:
        chosen = args.only.split(",")
        unknown = sorted(set(chosen) - {run.name for run in runs})
        if unknown:
            sys.exit(f"no such run: {', '.join(unknown)}")
        runs = sorted((run for run in runs if run.name in chosen), key=lambda run: chosen.index(run.name))
    if not runs:
        sys.exit("no runs selected")
    builds = {name: build for name, build in builds.items() if any(run.build == name for run in runs)}
    if args.print:
        for run in runs:
            print(run.name, run.build)
        print(f"{len(runs)} runs on {len(builds)} builds")
        for name in skipped:
            print(name, "not run (parameter set)")
        return 0

    folder = (ROOT / args.build).resolve()
    lock = threading.Lock()

    def log(text):
        with lock:
            print(text, flush=True)

    names_of = collections.defaultdict(set)
    for run in runs:
        names_of[run.build].add(run.name)
    failures = []
    build_seconds = {}
    run_seconds = {}
    start = time.time()
    if not args.report_only:
        # top-level builds in one lane and unit benches in the other, one C++ job for each unit bench,
        # so that at most compile-jobs + 1 compilers run at once
        top_pool = concurrent.futures.ThreadPoolExecutor(max_workers=1)
        unit_pool = concurrent.futures.ThreadPoolExecutor(max_workers=1)
        count = collections.Counter(run.build for run in runs)
        order = sorted(builds.values(), key=lambda b: -count[b.name])
        built = {}
        for b in order:
            pool, jobs = (top_pool, args.compile_jobs) if b.top == "tb_top" else (unit_pool, 1)
            built[pool.submit(build_one, b, folder / "builds" / b.name, jobs, log, args.reuse)] = b

        # runs start as their build lands, taken from each landed build in turn, so that one large
        # parameter set does not hold back the others
        ready = collections.OrderedDict()
        waiting = threading.Condition()
        landed = []

        def take():
            with waiting:
                while True:
                    for name in list(ready):
                        queue = ready.pop(name)
                        run = queue.pop(0)
                        if queue:
                            ready[name] = queue
                        return run
                    if len(landed) == len(built):
                        return None
                    waiting.wait()

        def worker():
            while (run := take()) is not None:
                ok, seconds = run_one(run, builds[run.build], folder / "runs" / run.name, args.timeout, log)
                with waiting:
                    run_seconds[run.name] = seconds
                    if not ok:
                        failures.append(run.name)

        workers = [threading.Thread(target=worker) for _ in range(args.jobs)]
        for thread in workers:
            thread.start()
        for future in concurrent.futures.as_completed(built):
            build = built[future]
            ok, build_seconds[build.name] = future.result()
            with waiting:
                mine = [run for run in runs if run.build == build.name]
                if ok:
                    ready[build.name] = mine
                else:
                    failures.extend(f"{run.name} (build {build.name} failed)" for run in mine)
                landed.append(build.name)
                waiting.notify_all()
        for thread in workers:
            thread.join()
        top_pool.shutdown()
        unit_pool.shutdown()

    data = [folder / "runs" / run.name / "coverage.dat" for run in runs]
    missing = [path for path in data if not path.exists()]
    for path in missing:
        if args.report_only:
            failures.append(f"{path.parent.name} (no coverage data)")
    data = [path for path in data if path.exists()]
    if not data:
        print("no coverage data")
        return 1
    merged = folder / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in data], check=True,
                   stdout=subprocess.DEVNULL)

    rules = read_exclusions(ROOT / args.exclusions)
    report = folder / "coverage.txt"
    lines, branches, bins, counts, stale, seen = summarize(read_points(merged), rules, report)
    if skipped:
        with open(report, "a") as out:
            out.write("top-level runs of the list at other parameter sets, not run\n")
            for name in skipped:
                out.write(f"  {name}\n")
    never = sorted(key for key, count in counts.items() if not count)

    # an exclusion that matches no point has lost its line
    for file, first, last, _ in stale:
        failures.append(f"exclusion {file}:{first}-{last} matches no coverage point")
    if not bins[1]:
        failures.append("no covergroup bins in the coverage data")

    # only the top level elaborates every module, so without it the figures leave modules out;
    # with it, a file without points holds no statements of its own
    quiet = [file for file in rtl_files() if file not in seen]
    if not any(builds[run.build].top == "tb_top" for run in runs if (folder / "runs" / run.name / "coverage.dat").exists()):
        failures.append("no top-level run in the data, so modules reached only from the top level are not counted")

    for name in sorted(build_seconds):
        mine = [seconds for run, seconds in run_seconds.items() if run in names_of[name]]
        print(f"{name}: build {build_seconds[name]:.0f} s, {len(mine)} runs, {sum(mine):.0f} s of simulation")
    if build_seconds:
        print(f"builds: {len(build_seconds)}, {sum(build_seconds.values()):.0f} s of build time")
    if run_seconds:
        print(f"runs: {len(run_seconds)}, {sum(run_seconds.values()):.0f} s of simulation time")
    print(f"wall time: {time.time() - start:.0f} s")
    if skipped:
        print(f"top-level runs not made: {len(skipped)} at sizes other than {' '.join(LEAST)}")
    print(f"line coverage of rtl/: {percent(lines):.1f}% ({lines[0]} of {lines[1]})")
    print(f"branch coverage of rtl/: {percent(branches):.1f}% ({branches[0]} of {branches[1]})")
    print(f"cover bins hit: {bins[0]} of {bins[1]}")
    for group, name in never:
        print(f"  bin never hit: {group} {name}")
    if quiet:
        print(f"files without coverage points: {' '.join(quiet)}")
    print(f"details in {report}")
    for name in failures:
        print(f"FAIL {name}")

    ok = not failures and not never and percent(lines) >= args.min and percent(branches) >= args.min
    print("coverage target met" if ok else f"coverage target missed (at least {args.min:.0f}% of lines and branches, "
          "every bin hit, every run passing)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
