#!/usr/bin/env python3
"""Run the simulation test list in parallel and print one summary line."""
import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SIM = ["poppy", "sim"]


def short(params):
    keys = {"NUM_SOCKETS": "n", "HT_DEPTH": "h", "RT_DEPTH": "r", "SF_ENTRIES": "sf", "SF_WAYS": "w"}
    parts = []
    for word in params:
        name, _, value = word[2:].partition("=")
        parts.append(keys.get(name, name.lower()) + value)
    return "_".join(parts)


def parse_top(list_file, suites):
    """Top-level list: name | parameters | plusargs | seed | suite | initial state."""
    tests = []
    names = {"extended": "ext"}
    for number, line in enumerate(list_file.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        cells = [cell.strip() for cell in line.split("|")]
        if len(cells) != 6:
            sys.exit(f"{list_file}:{number}: expected six cells")
        name, params, plusargs, seed, suite, start = cells
        suite = names.get(suite, suite)
        if suite not in ("ci", "ext", "known"):
            sys.exit(f"{list_file}:{number}: unknown suite {suite}")
        params = params.split()
        extra = params + ([] if plusargs == "-" else plusargs.split()) + [f"+TEST={name}", f"+SEED={seed}"]
        if start == "random":
            extra += [f"--two-state=random:{seed}", "--two-state-module", "acb_top"]
        test_id = f"top_{name}_{short(params)}_s{seed}"
        if suite in suites:
            tests.append((test_id, suite, "tb_top", ["dv/tests/tb_top.f"], seed, extra))
    return tests


def parse(list_file, suites):
    tests = []
    for number, line in enumerate(list_file.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        if len(words) < 5:
            sys.exit(f"{list_file}:{number}: expected name suite top filelists seed [args]")
        name, suite, top, lists, seed, *extra = words
        if suite not in ("ci", "ext", "known"):
            sys.exit(f"{list_file}:{number}: unknown suite {suite}")
        if suite in suites:
            tests.append((name, suite, top, lists.split(","), seed, extra))
    return tests


# default-size builds take several GB each, and more than three at once page the machine to a crawl
LARGE = threading.Semaphore(3)


def large(test):
    extra = test[5]
    return "-GSF_ENTRIES=262144" in extra or ("-GHT_DEPTH=384" in extra and "-GRT_DEPTH=384" in extra)


def run(test, build, timeout, threads, cache):
    if large(test):
        with LARGE:
            return run_one(test, build, timeout, threads, cache)
    return run_one(test, build, timeout, threads, cache)


def run_one(test, build, timeout, threads, cache):
    name, suite, top, lists, seed, extra = test
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    command = SIM + ["-f", str(ROOT / "rtl/models.f"), "-f", str(ROOT / "rtl/acb_top.f")]
    for item in lists:
        command += ["-f", str(ROOT / item)]
    command += ["--top", top, "--seed", seed, "--threads", str(threads)]
    if cache:
        command += ["--cache", str(cache)]
    command += extra
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    (folder / "sim.log").write_text(" ".join(command) + "\n" + output)
    passed = code == 0 and any(line.startswith("PASS") for line in output.splitlines())
    return name, suite, passed, time.time() - start, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/test_list.txt")
    parser.add_argument("--top-list", default="dv/tests/test_list.txt")
    parser.add_argument("--suites", default="ci,known")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--only", default="")
    # one simulator thread per test, because the tests themselves run in parallel
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--print", action="store_true")
    # runs of one parameter set share their compiled design through the simulator's cache
    parser.add_argument("--cache", default="")
    args = parser.parse_args()

    tests = parse(ROOT / args.list, args.suites.split(","))
    tests += parse_top(ROOT / args.top_list, args.suites.split(","))
    if args.only:
        tests = [t for t in tests if t[0] in args.only.split(",")]
    if not tests:
        sys.exit("no tests selected")
    if args.print:
        for test in tests:
            print(test[0], test[1])
        return 0
    build = ROOT / args.build
    cache = ROOT / args.cache if args.cache else None
    if cache:
        cache.mkdir(parents=True, exist_ok=True)
    # the long default-size runs start first, so they do not finish last
    tests.sort(key=lambda t: not large(t))
    failed, known_failed, passed = [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, suite, ok, seconds, output in pool.map(lambda t: run(t, build, args.timeout, args.threads, cache), tests):
            figures = [line for line in output.splitlines() if line.startswith("DATA_SLOT_FIGURE") or line.startswith("FIGURE")]
            for figure in figures:
                print(f"  {name}: {figure}")
            if ok:
                passed.append(name)
                state = "unexpected pass (known issue)" if suite == "known" else "pass"
            elif suite == "known":
                known_failed.append(name)
                state = "fail (known issue)"
            else:
                failed.append(name)
                state = "FAIL"
            print(f"{state:30s} {name} ({seconds:.0f} s)", flush=True)
            if not ok and suite != "known":
                tail = output.strip().splitlines()[-15:]
                print("\n".join("    " + line for line in tail))
    print(f"known issues failing: {len(known_failed)} {' '.join(known_failed)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
