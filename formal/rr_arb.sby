[tasks]
n2
n3
n4

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
n2: read_slang -I common rr_arb.sv acb_rr_arb.sv acb_find_first.sv --top fv_rr_arb -G N=2
n3: read_slang -I common rr_arb.sv acb_rr_arb.sv acb_find_first.sv --top fv_rr_arb -G N=3
n4: read_slang -I common rr_arb.sv acb_rr_arb.sv acb_find_first.sv --top fv_rr_arb -G N=4
prep -top fv_rr_arb

[files]
rr_arb.sv
../rtl/common/acb_rr_arb.sv
../rtl/common/acb_find_first.sv
common/acb_assert.svh ../rtl/common/acb_assert.svh
