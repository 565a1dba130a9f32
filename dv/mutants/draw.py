#!/usr/bin/env python3
"""Draw mutated RTL lines once and append them to the mutant table.

Lines are drawn with shuf from the logic lines of the named units, half from control logic and half
from datapath, and each gets the first fault of the fixed operator list that applies to it. Rows are
only ever added: an earlier draw is never redrawn. With --since, only lines added to rtl/ after that
revision are drawn, and a line whose text was removed elsewhere in the same diff counts as moved.
"""
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("+ 1", "- 1"),
    ("- 1", "+ 1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|credit|owner|busy|full|empty|grant|free|count)\w*")
SKIP = re.compile(r"^\s*($|//|`|import|module|endmodule|input|output|parameter|localparam|typedef|end|begin|else\s*begin|default|logic\s|acb_\w+_t\s|genvar|for\s*\(|assert|cover|\))")


def fault(text):
    """First operator of the list that applies, skipping the assignment arrow of a register."""
    for old, new in OPERATORS:
        at = text.find(old)
        if at < 0:
            continue
        if old in ("<=", " < ") and "(" not in text[:at]:
            continue
        return text.replace(old, new, 1) if at >= 0 else None
    return None


def added_lines(revision):
    """Lines added under rtl/ since the revision, less those moved from another place."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl/"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    removed, added, path, number = set(), set(), None, 0
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:]
        elif text.startswith("--- "):
            continue
        elif text.startswith("@@"):
            number = int(re.match(r"@@ -\S+ \+(\d+)", text).group(1))
        elif text.startswith("+"):
            added.add((path, number, " ".join(text[1:].split())))
            number += 1
        elif text.startswith("-"):
            removed.add(" ".join(text[1:].split()))
    return {(path, number) for path, number, text in added if text not in removed}


def candidates(files, new=None):
    control, data = [], []
    for path in files:
        in_assert = False
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            if "ifndef SYNTHESIS" in text:
                in_assert = True
            if in_assert:
                if "endif" in text:
                    in_assert = False
                continue
            if SKIP.match(text) or "ACB_ASSERT" in text or "rst_ni" in text:
                continue
            if fault(text) is None or (new is not None and (path, number) not in new):
                continue
            (control if CONTROL.search(text) else data).append(f"{path}:{number}")
    return control, data


def shuf(items, count, seed):
    if not items:
        return []
    result = subprocess.run(f"shuf -n {count} --random-source=<(yes {seed})", shell=True,
                            executable="/bin/bash", input="\n".join(items), capture_output=True,
                            text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", required=True, help="name=test=file,file")
    parser.add_argument("--count", type=int, required=True, help="rows per unit")
    parser.add_argument("--seed", default="acrylic")
    parser.add_argument("--since", help="draw only lines added after this revision")
    args = parser.parse_args()
    new = added_lines(args.since) if args.since else None

    rows = TABLE.read_text().splitlines() if TABLE.exists() else ["id\tunit\tfile\tline\told\tnew\ttest"]
    taken = {tuple(r.split("\t")[2:4]) for r in rows[1:]}
    # ids are never reused, also after rows whose lines are gone have left the table
    next_id = max([int(r.split("\t")[0][1:]) for r in rows[1:]], default=0) + 1
    for spec in args.unit:
        unit, test, files = spec.split("=")
        control, data = candidates(files.split(","), new)
        half = args.count // 2
        picks = shuf(control, half, args.seed + unit) + shuf(data, args.count - half, args.seed + unit + "d")
        for pick in picks:
            path, number = pick.rsplit(":", 1)
            if (path, number) in taken:
                continue
            text = (ROOT / path).read_text().splitlines()[int(number) - 1]
            rows.append("\t".join([f"M{next_id:02d}", unit, path, number, text.strip(),
                                   fault(text).strip(), test]))
            next_id += 1
    TABLE.write_text("\n".join(rows) + "\n")
    print(f"{len(rows) - 1} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    sys.exit(main())
