#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run the test that must catch it."""
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"


def rows(units, ids):
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(header, line.split("\t")))
        if (not units or row["unit"] in units) and (not ids or row["id"] in ids):
            yield row


def mutate(row, build):
    copy = build / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    for folder in ("rtl", "dv", "tools"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("mutants"))
    target = copy / row["file"]
    text = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(text) or text[number].strip() != row["old"]:
        # the line may have moved since the draw; it is gone only if its text is no longer there once
        moved = [index for index, line in enumerate(text) if line.strip() == row["old"]]
        if len(moved) != 1:
            return "line gone", ""
        number = moved[0]
    text[number] = text[number].replace(row["old"], row["new"], 1)
    target.write_text("".join(text))
    # Warnings count as errors here, as in make lint. The simulator otherwise only warns of a second
    # continuous writer of a variable, which the language and the synthesis read refuse.
    build_check = subprocess.run(["poppy", "sim", "--lint-only", "-Werror", "-f", "rtl/models.f", "-f",
                                  "rtl/acb_top.f", "--top", "acb_top"], cwd=copy, capture_output=True, text=True)
    if build_check.returncode != 0:
        return "build error", build_check.stdout + build_check.stderr
    result = subprocess.run([sys.executable, "tools/run_tests.py", "--only", row["test"], "--suites",
                             "ci,known,ext", "--jobs", "1", "--build", "build/test"],
                            cwd=copy, capture_output=True, text=True)
    log = (copy / "build/test" / row["test"] / "sim.log")
    if not log.exists():
        # a test id that the lists do not hold, or a runner fault, must not pass for a kill
        return "test did not run", result.stdout + result.stderr
    output = log.read_text()
    if "wall-clock limit" in output:
        return "timeout (not a kill)", output
    return ("killed" if result.returncode != 0 else "SURVIVED"), output


def prove(row, build):
    """A waived row stands only on a passing equivalence run of its own."""
    result = subprocess.run([sys.executable, "dv/mutants/equiv/equiv.py", row["id"], "--work",
                             str(build / ("equiv_" + row["id"])), "--jobs", "1"],
                            cwd=ROOT, capture_output=True, text=True)
    return result.returncode == 0, result.stdout + result.stderr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="")
    parser.add_argument("--ids", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default="build/mutants")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    selected = list(rows(set(filter(None, args.units.split(","))), set(filter(None, args.ids.split(",")))))
    if not selected:
        sys.exit("no mutants selected")
    waivers = {}
    waiver_file = ROOT / "dv/mutants/waivers.tsv"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines()[1:]:
            waivers[line.split("\t")[0]] = line.split("\t")[1]
    if len(waivers) > 2:
        sys.exit("more than two waived mutants")
    # rows that survive every test so far and are not proved equivalent, each listed with its reason
    known = {}
    known_file = ROOT / "dv/mutants/known.tsv"
    if known_file.exists():
        for line in known_file.read_text().splitlines()[1:]:
            known[line.split("\t")[0]] = line.split("\t")[1]
    survivors = 0
    known_survivors = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # equivalence runs start first, as each takes longer than one test
        proofs = {row["id"]: pool.submit(prove, row, build) for row in selected if row["id"] in waivers}
        for row, (state, _) in zip(selected, pool.map(lambda r: mutate(r, build), selected)):
            if row["id"] in proofs:
                proved, log = proofs[row["id"]].result()
                if state == "killed":
                    state = "killed, waiver not needed"
                elif state == "SURVIVED" and proved:
                    state = "survived, proved equivalent, waived: " + waivers[row["id"]]
                else:
                    state += ", waived but NOT PROVED equivalent"
                if not proved:
                    print("\n".join("    " + line for line in log.strip().splitlines()[-6:]))
            if row["id"] in known and state == "SURVIVED":
                state = "SURVIVED, known issue: " + known[row["id"]]
                known_survivors += 1
            print(f"{row['id']} {row['unit']:6s} {row['file']}:{row['line']} {state}", flush=True)
            if not state.startswith("killed") and not state.startswith("survived, proved") \
                    and not state.startswith("SURVIVED, known issue"):
                survivors += 1
    print(f"{len(selected) - survivors - known_survivors} passed, {known_survivors} known to survive, "
          f"{survivors} failed")
    return 1 if survivors else 0


if __name__ == "__main__":
    sys.exit(main())
