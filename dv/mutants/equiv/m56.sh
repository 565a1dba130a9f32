#!/bin/sh
# proof that mutant M56 is equivalent to the home tracker
# usage: m56.sh [work directory] [task]
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
work=${1:-${TMPDIR:-/tmp}/acb_m56}
task=${2:-kind}

rm -rf "$work"
mkdir -p "$work"
cp -r "$root/rtl" "$work/rtl"

python3 - "$root" "$work" "$here" <<'PY'
import sys
from pathlib import Path

root, work, here = (Path(arg) for arg in sys.argv[1:])

# the mutated line must still be where the mutant table puts it
for row in (root / "dv/mutants/mutants.tsv").read_text().splitlines():
    fields = row.split("\t")
    if fields[0] == "M56":
        _, _, path, line, original, _, _ = fields
        break
else:
    sys.exit("M56 missing from the mutant table")
source = (work / path).read_text().splitlines(keepends=True)
if source[int(line) - 1].strip() != original.strip():
    sys.exit(f"{path}:{line} no longer holds the line M56 changes")

# helpers go at the end of the per-entry block, ahead of its simulation checks
anchor = next(i for i, text in enumerate(source) if "HT_WB_READ_WAIT) && !sf_rsp_retry_i" in text)
place = next(i for i in range(anchor, len(source)) if source[i].startswith("`ifndef SYNTHESIS"))
helper = (here / "m56_helper.sv").read_text()
source.insert(place, helper)
end = max(i for i, text in enumerate(source) if text.startswith("endmodule"))
source.insert(end, (here / "m56_reset.sv").read_text())
(work / path).write_text("".join(source))

# the free-entry pick holds its choice as both a one-hot vector and an index
pick = work / "rtl/common/acb_rr_pick.sv"
source = pick.read_text().splitlines(keepends=True)
place = next(i for i, text in enumerate(source) if "assign held_index[group]" in text)
source.insert(place, (here / "m56_pick.sv").read_text())
pick.write_text("".join(source))

# file list with absolute paths
files = []
for name in ("rtl/models.f", "rtl/acb_top.f"):
    for entry in (root / name).read_text().split():
        if entry.startswith("+incdir+"):
            files.append("+incdir+" + str(work / entry[len("+incdir+"):]))
        else:
            files.append(str(work / entry))
(work / "m56.f").write_text("\n".join(files) + "\n")
PY

cp "$here/m56.sby" "$work/m56.sby"
cd "$work"
sby -f m56.sby "$task"
