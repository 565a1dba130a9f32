#!/usr/bin/env python3
"""Run the simulation test list in parallel and print one summary line."""
import argparse
import os
import pathlib
import shlex
import signal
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


# default-size builds take about 5 GB each, and three of them beside five small runs page the machine
LARGE_LIMIT = 2

FALLBACK_NOTE = "poppy: note: starting anew"


def large(test):
    extra = test[5]
    return "-GSF_ENTRIES=262144" in extra or ("-GHT_DEPTH=384" in extra and "-GRT_DEPTH=384" in extra)


def design_key(test):
    """Runs that differ only in seed and plusargs share one compiled design."""
    _, _, top, lists, _, extra = test
    return (top, tuple(lists), tuple(word for word in extra if word.startswith("-G")))


def read_times(path):
    times = {}
    if path.exists():
        for line in path.read_text().splitlines()[1:]:
            cells = line.split("\t")
            times[cells[0]] = float(cells[1])
    return times


def write_times(path, times):
    rows = sorted(times.items(), key=lambda item: (-item[1], item[0]))
    path.write_text("id\tcpu_seconds\n" + "".join(f"{name}\t{seconds:.0f}\n" for name, seconds in rows))


class JobServer:
    """Slots of a calling make -j, so that tests share the machine with the steps beside them."""

    def __init__(self):
        self.implicit = threading.Lock()
        self.read_fd = self.write_fd = None
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth="):
                auth = word.split("=", 1)[1]
                try:
                    if auth.startswith("fifo:"):
                        self.read_fd = os.open(auth[5:], os.O_RDONLY)
                        self.write_fd = os.open(auth[5:], os.O_WRONLY)
                    else:
                        read_fd, write_fd = (int(number) for number in auth.split(","))
                        os.fstat(read_fd)
                        os.fstat(write_fd)
                        self.read_fd, self.write_fd = read_fd, write_fd
                except (OSError, ValueError):
                    # make closes its pipe to recipe lines not marked recursive, which then go by --jobs
                    self.read_fd = self.write_fd = None

    def acquire(self):
        # the slot make gave this command is taken first, and without a calling make slots are free
        if self.implicit.acquire(blocking=False):
            return None
        return os.read(self.read_fd, 1) if self.read_fd is not None else b""

    def release(self, token):
        if token is None:
            self.implicit.release()
        elif token:
            os.write(self.write_fd, token)


class Scheduler:
    """Hands out the longest waiting test within the large-build limit."""

    def __init__(self, tests, times):
        # a large test without a recorded time may be a new long run and goes first, a small one
        # is placed as if it took the median time
        recorded = sorted(times.values())
        median = recorded[len(recorded) // 2] if recorded else 0.0

        def priority(test):
            if test[0] in times:
                return -times[test[0]]
            return -float("inf") if large(test) else -median

        self.pending = sorted(tests, key=priority)
        self.lock = threading.Condition()
        self.large_running = 0
        self.compiling = set()
        self.compiled = set()

    def take(self, idle=None):
        """The next test, or None when the queue is empty. idle() is called before waiting for a large slot."""
        with self.lock:
            while True:
                if not self.pending:
                    return None
                allowed = [t for t in self.pending if not (large(t) and self.large_running >= LARGE_LIMIT)]
                if allowed:
                    break
                if idle:
                    idle()
                self.lock.wait()
            # A small design being compiled by another run is left for later, so it is not compiled
            # twice. Large runs compile on their own and are never held back.
            ready = [t for t in allowed
                     if large(t) or design_key(t) in self.compiled or design_key(t) not in self.compiling]
            test = (ready or allowed)[0]
            self.pending.remove(test)
            if large(test):
                self.large_running += 1
            if design_key(test) not in self.compiled:
                self.compiling.add(design_key(test))
            return test

    def done(self, test):
        with self.lock:
            if large(test):
                self.large_running -= 1
            self.compiling.discard(design_key(test))
            self.compiled.add(design_key(test))
            self.lock.notify_all()


def run_one(test, build, timeout, threads, cache):
    name, suite, top, lists, seed, extra = test
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    command = SIM + ["-f", str(ROOT / "rtl/models.f"), "-f", str(ROOT / "rtl/acb_top.f")]
    for item in lists:
        command += ["-f", str(ROOT / item)]
    command += ["--top", top, "--seed", seed, "--threads", str(threads)]
    # the build takes a thread per core by default, so eight parallel runs put eight times as many
    # threads as cores on the machine, and that is when the fallback note below was seen most
    command += ["--build-threads", "1"]
    # A cached default-size design failed to load and the simulator then ran it more slowly than a
    # fresh compile (tools README), so large runs do not use the cache.
    if cache and not large(test):
        command += ["--cache", str(cache)]
    command += extra
    start = time.time()
    output = ""
    for attempt in range(2):
        code, expired, fallback, usage, text = attempt_run(command, timeout - (time.time() - start),
                                                          restart=attempt == 0)
        output += text
        if not fallback:
            break
        # the simulator's slower mode after an internal fault takes several times as long, so the
        # run is stopped at the note and started once more from the beginning
        output += "\nrunner: stopped at the simulator's fallback note and started again\n"
    if expired:
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    if code < 0 and not expired:
        output += f"\nended by signal {-code}\n"
    (folder / "sim.log").write_text(" ".join(command) + "\n" + output)
    passed = code == 0 and any(line.startswith("PASS") for line in output.splitlines())
    cpu = usage.ru_utime + usage.ru_stime
    return name, suite, passed, time.time() - start, cpu, usage.ru_maxrss // 1024, start, output


def attempt_run(command, timeout, restart):
    """One run of the simulator. With restart, a fallback note stops it at once."""
    process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace", start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        kill()

    def kill():
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(max(timeout, 1), stop)
    timer.start()
    lines = []
    fallback = False
    for line in process.stdout:
        lines.append(line)
        if restart and FALLBACK_NOTE in line:
            fallback = True
            kill()
            break
    lines.append(process.stdout.read())
    # wait4 gives the CPU time of this run alone, which the load of other runs does not inflate
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.stdout.close()
    code = os.waitstatus_to_exitcode(status)
    return code, expired.is_set(), fallback and not expired.is_set(), usage, "".join(lines)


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
    # CPU seconds per test from an earlier run, longest started first
    parser.add_argument("--times", default="dv/test_times.tsv")
    parser.add_argument("--record-times", action="store_true")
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
    build.mkdir(parents=True, exist_ok=True)
    cache = ROOT / args.cache if args.cache else None
    if cache:
        cache.mkdir(parents=True, exist_ok=True)
    scheduler = Scheduler(tests, read_times(ROOT / args.times))
    failed, known_failed, passed = [], [], []
    measured = {}
    report = threading.Lock()
    suite_start = time.time()
    profile = open(build / "profile.tsv", "w")
    profile.write("id\tstart_s\twall_s\tcpu_s\trss_mb\tfirst_of_design\n")

    jobserver = JobServer()

    def worker():
        token = held = False

        # A worker left waiting for a large slot gives its slot back to make meanwhile. The next large
        # test is taken by the worker whose large test ended, which still holds its own slot.
        def idle():
            nonlocal held
            if held:
                jobserver.release(token)
                held = False

        while True:
            if not held and scheduler.pending:
                token, held = jobserver.acquire(), True
            test = scheduler.take(idle)
            if test is None:
                break
            if not held:
                token, held = jobserver.acquire(), True
            first = large(test) or design_key(test) not in scheduler.compiled
            try:
                name, suite, ok, seconds, cpu, rss, start, output = run_one(test, build, args.timeout,
                                                                            args.threads, cache)
            except Exception as error:
                # a run that could not start fails like one that did
                name, suite, ok, seconds, cpu, rss, start, output = (test[0], test[1], False, 0.0, 0.0, 0,
                                                                     time.time(), f"runner: {error!r}")
            scheduler.done(test)
            with report:
                measured[name] = cpu
                profile.write(f"{name}\t{start - suite_start:.0f}\t{seconds:.0f}\t{cpu:.0f}\t{rss}\t{int(first)}\n")
                profile.flush()
                figures = [line for line in output.splitlines()
                           if line.startswith("DATA_SLOT_FIGURE") or line.startswith("FIGURE")]
                for figure in figures:
                    print(f"  {name}: {figure}")
                # the simulator's fallback after an internal fault runs several times slower
                if FALLBACK_NOTE in output:
                    restarted = "runner: stopped at the simulator's fallback note" in output
                    print(f"  {name}: simulator fell back to its slower mode (tools README)"
                          + (", run started again" if restarted else ""))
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
            # once nothing waits, the slot goes back to make for the steps beside the tests
            if held and not scheduler.pending:
                jobserver.release(token)
                held = False
        if held:
            jobserver.release(token)

    workers = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    profile.close()

    # a test that a worker lost on a runner fault fails like one that ran
    reported = set(passed + failed + known_failed)
    lost = [test[0] for test in tests if test[0] not in reported]
    for name in lost:
        print(f"{'FAIL':30s} {name} (not run)")
    failed += lost
    if args.record_times:
        times = read_times(ROOT / args.times)
        times.update(measured)
        write_times(ROOT / args.times, times)
    print(f"known issues failing: {len(known_failed)} {' '.join(known_failed)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
