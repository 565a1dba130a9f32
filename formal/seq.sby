[tasks]
e3l1
e4l1
e4l2r2
e5l2r3

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
e3l1: read_slang -I common acb_pkg.sv seq.sv acb_seq.sv --top fv_seq -G ENTRIES=3 -G LOOKUPS=1 -G LINE_LIMIT=0
e4l1: read_slang -I common acb_pkg.sv seq.sv acb_seq.sv --top fv_seq -G ENTRIES=4 -G LOOKUPS=1 -G LINE_LIMIT=0
e4l2r2: read_slang -I common acb_pkg.sv seq.sv acb_seq.sv --top fv_seq -G ENTRIES=4 -G LOOKUPS=2 -G LINE_LIMIT=2
e5l2r3: read_slang -I common acb_pkg.sv seq.sv acb_seq.sv --top fv_seq -G ENTRIES=5 -G LOOKUPS=2 -G LINE_LIMIT=3
prep -top fv_seq

[files]
seq.sv
../rtl/acb_pkg.sv
../rtl/acb_seq.sv
common/acb_assert.svh ../rtl/common/acb_assert.svh
