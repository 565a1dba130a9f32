#!/usr/bin/env python3
"""Line, branch and cover-point coverage of rtl/, built and run with Verilator."""
import argparse
import collections
import os
import pathlib
import re
import resource
import shlex
import shutil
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

# The top level is built without its concurrent assertions, which the simulator's runs of make test
# check. Its C++ is compiled at -O0, because one four-socket build gives several hundred megabytes of
# it. The unit benches run for seconds, so their compile is also cut to -O0.
TOP_FLAGS = ["--no-assert"]
UNIT_FLAGS = ["--assert"]
TOP_OPT = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
UNIT_OPT = TOP_OPT

# The coverage suite runs the top level at the least sizes of each socket count.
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


def read_rows(path):
    """Rows of the coverage suite beyond the first of each test and socket count."""
    rows = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}:{number}: a row needs the reason it is run")
        rows[name] = number
    return rows


def read_top_list(path, suites, builds, runs, coverage_rows, skipped):
    """Every row of the suites, or with coverage_rows the coverage suite: at the least sizes, the
    first row of each test and socket count, and the rows that coverage_rows names (a run name,
    or a test name for all of its rows)."""
    names = {"extended": "ext"}
    first = set()
    named = set()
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
        run_name = f"top_{name}_{short(params)}_s{seed}"
        if coverage_rows is not None:
            sockets = [word for word in params if word.startswith("-GNUM_SOCKETS=")]
            key = (name, tuple(sockets))
            if tuple(sorted(params)) not in TOP_SETS:
                skipped.append(run_name)
                continue
            if key in first and run_name not in coverage_rows and name not in coverage_rows:
                skipped.append(run_name)
                continue
            first.add(key)
            named.update({run_name, name} & set(coverage_rows))
        build = Build(f"tb_top_{short(params)}", "tb_top", ("dv/tests/tb_top.f",), tuple(params))
        builds.setdefault(build.name, build)
        runs.append(Run(run_name, build.name, seed,
                        plusargs + [f"+TEST={name}", f"+SEED={seed}"], start == "random"))
    if coverage_rows is not None:
        lost = sorted(set(coverage_rows) - named)
        if lost:
            sys.exit(f"coverage rows not in the ci suite at the least sizes: {', '.join(lost)}")


class Scheduler:
    """Worker threads that share CPU slots among the builds and runs. Each task holds a slot of a
    GNU make jobserver while it runs, and the C++ compile of a build takes its further jobs from
    the same slots, so no more than the given number of processes run at once. A build goes ahead
    of any run, so that the builds land early and the runs fill the slots behind them."""

    def __init__(self, slots, folder):
        self.slots = slots
        self.tasks = []
        self.order = 0
        self.cond = threading.Condition()
        self.open = 0
        folder.mkdir(parents=True, exist_ok=True)
        self.fifo = folder / "jobserver"
        if self.fifo.exists():
            self.fifo.unlink()
        os.mkfifo(self.fifo)
        self.fd = os.open(self.fifo, os.O_RDWR)
        os.write(self.fd, b"+" * slots)
        self.makeflags = f"-j --jobserver-auth=fifo:{self.fifo}"

    def add(self, rank, action):
        with self.cond:
            self.tasks.append((rank, self.order, action))
            self.order += 1
            self.open += 1
            self.cond.notify_all()

    def take(self):
        with self.cond:
            while True:
                if self.tasks:
                    best = min(self.tasks)
                    self.tasks.remove(best)
                    return best[2]
                if self.open == 0:
                    return None
                self.cond.wait()

    def done(self):
        with self.cond:
            self.open -= 1
            self.cond.notify_all()

    def run(self):
        def worker():
            while (action := self.take()) is not None:
                token = os.read(self.fd, 1)
                try:
                    action()
                finally:
                    os.write(self.fd, token)
                    self.done()

        threads = [threading.Thread(target=worker) for _ in range(self.slots)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        os.close(self.fd)
        self.fifo.unlink()


def measured(command, timeout=None, **options):
    """Exit code and CPU seconds of a command and the children it waited for."""
    process = subprocess.Popen(command, **options)
    start = time.time()
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if timeout and time.time() - start > timeout:
            process.kill()
            pid, status, usage = os.wait4(process.pid, 0)
            process.returncode = -1
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.1)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def bundle_small_files(obj, top, small=65536, most=2000000):
    """Gather the small C++ files of a build into a few that include them, as Verilator's own
    single-file build does. Each compile loads the precompiled header first, which is 171 MB at
    the least two-socket set and takes about 1.4 s of CPU, and the testbench's classes give some
    five hundred files of under 10 kB."""
    path = obj / f"{top}_classes.mk"
    lines = path.read_text().splitlines()
    out = []
    index = 0
    bundles = 0
    while index < len(lines):
        line = lines[index]
        out.append(line)
        index += 1
        if not line.startswith(("VM_CLASSES_FAST +=", "VM_CLASSES_SLOW +=")):
            continue
        names = []
        while index < len(lines) and lines[index].strip() not in ("", "\\"):
            names.append(lines[index].strip().rstrip("\\").strip())
            index += 1
        kept, groups, size = [], [[]], 0
        for name in names:
            bytes_ = (obj / f"{name}.cpp").stat().st_size
            if bytes_ >= small or "__bundle_" in name:
                kept.append(name)
                continue
            if size + bytes_ > most and groups[-1]:
                groups.append([])
                size = 0
            groups[-1].append(name)
            size += bytes_
        for group in groups:
            if not group:
                continue
            name = f"{top}__bundle_{bundles}"
            bundles += 1
            (obj / f"{name}.cpp").write_text("".join(f'#include "{member}.cpp"\n' for member in group))
            kept.append(name)
        out.extend(f"  {name} \\" for name in kept)
    path.write_text("\n".join(out) + "\n")


def build_one(build, folder, makeflags, log, reuse):
    folder.mkdir(parents=True, exist_ok=True)
    binary = folder / "obj" / f"V{build.top}"
    if reuse and binary.exists():
        log(f"{'reused':14s} {build.name}")
        return True, 0.0
    top = build.top == "tb_top"

    # Verilator skips a build it finds up to date, and its make keeps precompiled headers made with
    # other flags, so every build starts from an empty folder
    shutil.rmtree(folder / "obj", ignore_errors=True)
    command = ["verilator"] + VERILATOR_FLAGS + (TOP_FLAGS if top else UNIT_FLAGS)
    command += ["--top-module", build.top, "--Mdir", str(folder / "obj")]
    command += list(build.params)
    for item in RTL_LISTS + list(build.lists):
        command += ["-f", item]

    # the C++ is compiled after Verilator has exited, because both at once ran the machine out of
    # memory, and without -j, because make then takes its jobs from the shared slots
    compile_command = ["make", "-C", str(folder / "obj"), "-f", f"V{build.top}.mk"]
    compile_command += (TOP_OPT if top else UNIT_OPT) + [f"V{build.top}"]
    environment = dict(os.environ, MAKEFLAGS=makeflags)
    start = time.time()
    steps = []
    with open(folder / "build.log", "w") as out:
        code = 0
        for name, step in (("Verilator", command), ("C++", compile_command)):
            out.write(" ".join(step) + "\n")
            out.flush()
            begin = time.time()
            code, cpu = measured(step, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, env=environment)
            steps.append(f"{name} {time.time() - begin:.0f} s, {cpu:.0f} s of CPU")
            if code != 0:
                break
            if name == "Verilator":
                bundle_small_files(folder / "obj", f"V{build.top}")
    ok = code == 0 and binary.exists()
    log(f"{'built' if ok else 'BUILD FAILED':14s} {build.name} ({'; '.join(steps)})")
    return ok, time.time() - start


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
    log_file = folder / "sim.log"
    with open(log_file, "w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        code, cpu = measured(command, timeout=timeout, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
        if code is None:
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
    seconds = time.time() - start
    output = log_file.read_text(errors="replace")
    ok = code == 0 and data.exists() and any(line.startswith("PASS") for line in output.splitlines())
    log(f"{'pass' if ok else 'FAIL':14s} {run.name} ({seconds:.0f} s, {cpu:.0f} s of CPU)")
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
    """Lines FILE:LINE or FILE:FIRST-LAST, and bins as 'bin GROUP BIN', each with its reason."""
    if not path.exists():
        sys.exit(f"{path}: no such exclusion list")
    rules = []
    bins = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("bin "):
            words = line.split(None, 3)
            if len(words) < 4:
                sys.exit(f"{path}:{number}: expected bin GROUP BIN and its reason")
            bins[(words[1], words[2])] = number
            continue
        where, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}:{number}: an exclusion needs its reason")
        file, _, lines = where.partition(":")
        first, _, last = lines.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            sys.exit(f"{path}:{number}: expected FILE:LINE, FILE:FIRST-LAST or bin GROUP BIN")
        if not (ROOT / file).is_file():
            sys.exit(f"{path}:{number}: no such file {file}")
        rules.append((file, int(first), int(last or first), reason.strip()))
    return rules, bins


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
            group = fields.get("page", "").partition("/")[2]
            name = fields.get("h", "")
            if name.startswith(group + "."):
                name = name[len(group) + 1:]
            key = (group.removeprefix("__vlAnonCG_"), name)
            if not key[0] or not key[1]:
                sys.exit(f"covergroup point without its group or bin: {fields}")
            bins[key] = bins.get(key, 0) + count
            continue
        if kind not in ("line", "branch", "expr", "toggle", "") and not kind.startswith("user"):
            sys.exit(f"coverage point of unknown type {kind}: {fields}")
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
    parser.add_argument("--rows", default="dv/cov/rows", help="rows of the coverage suite beyond the first")
    parser.add_argument("--full", action="store_true", help="every top-level row of the suites, at every size")
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--jobs", type=int, default=3, help="build steps and runs at once")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--only", default="", help="comma-separated run names")
    parser.add_argument("--exclusions", default="dv/cov/exclusions")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--print", action="store_true")
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("--report-only", action="store_true", help="merge the runs already in the build folder")
    parser.add_argument("--reuse", action="store_true", help="keep builds whose binary exists")
    args = parser.parse_args()

    suites = args.suites.split(",")
    builds, runs = {}, []
    read_unit_list(ROOT / args.list, suites, builds, runs)
    skipped = []
    rows = None if args.full else read_rows(ROOT / args.rows)
    read_top_list(ROOT / args.top_list, suites, builds, runs, rows, skipped)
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
            print(name, "not run")
        return 0

    folder = (ROOT / args.build).resolve()
    lock = threading.Lock()

    def log(text):
        with lock:
            print(text, flush=True)

    failures = []
    build_seconds = {}
    run_seconds = {}
    start = time.time()
    if not args.report_only:
        # runs of earlier passes, longest first
        times = {}
        times_file = folder / "run_times.tsv"
        if times_file.exists():
            for line in times_file.read_text().splitlines():
                name, _, seconds = line.partition("\t")
                times[name] = float(seconds or 0)
        scheduler = Scheduler(args.jobs, folder)

        def landed(build, ok, seconds):
            mine = [run for run in runs if run.build == build.name]
            with lock:
                build_seconds[build.name] = seconds
                if not ok:
                    failures.extend(f"{run.name} (build {build.name} failed)" for run in mine)
                    return
            if args.build_only:
                return
            for run in mine:
                def action(run=run):
                    ok, seconds = run_one(run, builds[run.build], folder / "runs" / run.name, args.timeout, log)
                    with lock:
                        run_seconds[run.name] = seconds
                        if not ok:
                            failures.append(run.name)
                scheduler.add((1, -times.get(run.name, 0.0)), action)

        # the largest builds first, four sockets ahead of three and two
        def size(build):
            sockets = [int(word.partition("=")[2]) for word in build.params if word.startswith("-GNUM_SOCKETS=")]
            return (build.top != "tb_top", -(sockets[0] if sockets else 4))

        for rank, build in enumerate(sorted(builds.values(), key=size)):
            def action(build=build):
                ok, seconds = build_one(build, folder / "builds" / build.name, scheduler.makeflags, log, args.reuse)
                landed(build, ok, seconds)
            scheduler.add((0, rank), action)
        scheduler.run()
        old = dict(times)
        old.update(run_seconds)
        folder.mkdir(parents=True, exist_ok=True)
        times_file.write_text("".join(f"{name}\t{seconds:.0f}\n" for name, seconds in sorted(old.items())))
        if args.build_only:
            for name in sorted(build_seconds):
                print(f"{name}: build {build_seconds[name]:.0f} s")
            return 1 if failures else 0

    data = [folder / "runs" / run.name / "coverage.dat" for run in runs]
    for path in data:
        if not path.exists() and args.report_only:
            failures.append(f"{path.parent.name} (no coverage data)")
    data = [path for path in data if path.exists()]
    if not data:
        print("no coverage data")
        return 1
    merged = folder / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in data], check=True,
                   stdout=subprocess.DEVNULL)

    rules, bin_rules = read_exclusions(ROOT / args.exclusions)
    report = folder / "coverage.txt"
    lines, branches, bins, counts, stale, seen = summarize(read_points(merged), rules, report)
    with open(report, "a") as out:
        out.write("top-level rows of the suites not run\n")
        for name in skipped:
            out.write(f"  {name}\n")

    # an excluded bin that was hit, or that names no bin, is an error in the list
    never = sorted(key for key, count in counts.items() if not count and key not in bin_rules)
    for key in sorted(bin_rules):
        if key not in counts:
            failures.append(f"excluded bin {key[0]} {key[1]} is not a bin of the coverage data")
        elif counts[key]:
            failures.append(f"excluded bin {key[0]} {key[1]} was hit {counts[key]} times")
    excluded_bins = sum(1 for key in bin_rules if key in counts and not counts[key])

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
        mine = [seconds for run, seconds in run_seconds.items() if any(r.name == run and r.build == name for r in runs)]
        print(f"{name}: build {build_seconds[name]:.0f} s, {len(mine)} runs, {sum(mine):.0f} s of simulation")
    if run_seconds:
        print(f"runs: {len(run_seconds)}, {sum(run_seconds.values()):.0f} s of simulation time")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"wall time: {time.time() - start:.0f} s, {usage.ru_utime + usage.ru_stime:.0f} s of CPU")
    if skipped:
        print(f"top-level rows of the suites not run: {len(skipped)}")
    print(f"line coverage of rtl/: {percent(lines):.1f}% ({lines[0]} of {lines[1]})")
    print(f"branch coverage of rtl/: {percent(branches):.1f}% ({branches[0]} of {branches[1]})")
    print(f"cover bins hit: {bins[0]} of {bins[1]}, {excluded_bins} excluded as unreachable")
    for group, name in never:
        print(f"  bin never hit: {group} {name}")
    if quiet:
        print(f"files without coverage points: {' '.join(quiet)}")
    print(f"details in {report}")
    for name in failures:
        print(f"FAIL {name}")

    ok = not failures and not never and percent(lines) >= args.min and percent(branches) >= args.min
    print("coverage target met" if ok else f"coverage target missed (at least {args.min:.0f}% of lines and branches, "
          "every bin hit or excluded, every run passing)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
