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

# The proof covers the kept term only, so stop if hit_q gains another reader.
def uses(name, source_path):
    text = (root / source_path).read_text()
    return sorted(" ".join(line.split()) for line in text.splitlines() if name in line)

expected = {
    ("hit_q", "rtl/acb_ht_entry.sv"): [
        "assign hit_o = hit_q;",
        "hit_q[entry] <= 1'b0;",
        "hit_q[entry] <= sf_rsp_hit_i;",
        "logic [ENTRIES-1:0] hit_q;",
    ],
    ("hit_q", "rtl/acb_ht.sv"): [
        ".hit_i (hit_q),",
        ".hit_o (hit_q),",
        "logic [ENTRIES-1:0] hit_q;",
    ],
    ("hit_i", "rtl/acb_ht_reply.sv"): [
        "input logic [ENTRIES-1:0] hit_i,",
        "kept: hit_i[entry] && ((rec_i[entry].present[NP-1:0] & peer_bit(peer_i[entry])) != '0),",
    ],
}
for (name, source_path), lines in expected.items():
    if uses(name, source_path) != sorted(lines):
        sys.exit(f"{source_path}: {name} is used in a way the proof does not cover")
connections = " ".join((root / "rtl/acb_ht.sv").read_text().split())
if ".rec_i (rec_q), .peer_i (peer_q)," not in connections:
    sys.exit("rtl/acb_ht.sv: the reply no longer reads rec_q and peer_q")

# helpers go at the end of the per-entry block, ahead of its simulation checks
anchor = next(i for i, text in enumerate(source) if "HT_WB_READ_WAIT) && !sf_rsp_retry_i" in text)
place = next(i for i in range(anchor, len(source)) if source[i].startswith("`ifndef SYNTHESIS"))
helper = (here / "m56_helper.sv").read_text()
source.insert(place, helper)
(work / path).write_text("".join(source))

# the reset and the free-entry helper go in the tracker itself
tracker = work / "rtl/acb_ht.sv"
source = tracker.read_text().splitlines(keepends=True)
end = max(i for i, text in enumerate(source) if text.startswith("endmodule"))
source.insert(end, (here / "m56_reset.sv").read_text())
tracker.write_text("".join(source))

# the free-entry pick holds its choice as both a one-hot vector and an index
pick = work / "rtl/common/acb_rr_pick_staged.sv"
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
