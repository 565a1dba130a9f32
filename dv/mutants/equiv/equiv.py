#!/usr/bin/env python3
"""Prove one mutant of the mutant table equivalent to the original RTL with eqy."""
import argparse
import os
import pathlib
import shutil
import signal
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"


def row_of(mutant):
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(header, line.split("\t")))
        if row["id"] == mutant:
            return row
    sys.exit(f"{mutant}: not in the mutant table")


def copy_rtl(side, row=None):
    shutil.copytree(ROOT / "rtl", side / "rtl")
    if row:
        target = side / row["file"]
        text = target.read_text().splitlines(keepends=True)
        # the same search as the mutant runner, so both change the same line
        number = int(row["line"]) - 1
        if number >= len(text) or text[number].strip() != row["old"]:
            moved = [index for index, line in enumerate(text) if line.strip() == row["old"]]
            if len(moved) != 1:
                sys.exit(f"{row['id']}: {row['file']} no longer holds the mutated line once")
            number = moved[0]
        text[number] = text[number].replace(row["old"], row["new"], 1)
        target.write_text("".join(text))

    # absolute paths, because eqy runs the reader from its own folder
    files = []
    for name in ("rtl/models.f", "rtl/acb_top.f"):
        for entry in (side / name).read_text().split():
            if entry.startswith("+incdir+"):
                files.append("+incdir+" + str(side / entry[len("+incdir+"):]))
            else:
                files.append(str(side / entry))
    (side / "files.f").write_text("\n".join(files) + "\n")
    return side / "files.f"


def end_session(session):
    for entry in pathlib.Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
            if int(fields[3]) == session:
                os.kill(int(entry.name), signal.SIGKILL)
        except (OSError, IndexError, ValueError):
            pass


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("--work", default="")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    row = row_of(args.mutant)
    config = HERE / f"{args.mutant.lower()}.eqy"
    if not config.exists():
        sys.exit(f"{args.mutant}: no eqy configuration {config.name}")
    work = pathlib.Path(args.work or f"/tmp/acb_equiv_{args.mutant.lower()}").resolve()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    gold = copy_rtl(work / "gold")
    gate = copy_rtl(work / "gate", row)
    text = config.read_text().replace("@GOLD@", str(gold)).replace("@GATE@", str(gate))
    (work / "proof.eqy").write_text(text)

    # eqy's own limit covers single partitions only, so the whole run is bounded here. The solvers
    # run in process groups of eqy's make, so every process of the session is ended, or they would
    # go on running.
    command = ["eqy", "-f", "proof.eqy", "-d", "proof", "-j", str(args.jobs)]
    process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=args.timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        end_session(process.pid)
        output, _ = process.communicate()
        output += f"\nno answer within {args.timeout} s\n"
        code = -1
    (work / "equiv.log").write_text(output)

    proved = code == 0 and "DONE (PASS" in output and (work / "proof" / "PASS").exists()
    summary = [line for line in output.splitlines() if "summary" in line or "DONE" in line]
    print("\n".join(summary[-3:]))
    if proved:
        print(f"{args.mutant}: proved equivalent")
        return 0
    failed = [line.split("run: ")[-1] for line in output.splitlines() if "Could not prove" in line]
    print("\n".join(failed[:5]))
    print(f"{args.mutant}: not proved equivalent (log in {work / 'equiv.log'})")
    return 1


if __name__ == "__main__":
    sys.exit(main())
