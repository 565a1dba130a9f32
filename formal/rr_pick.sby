[tasks]
n3g4
n4g2
n5g2
n6g2

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
n3g4: read_slang -I common rr_pick.sv acb_rr_pick_staged.sv acb_rr_pick.sv acb_rr_arb.sv acb_find_first.sv --top fv_rr_pick -G N=3 -G GROUP=4
n4g2: read_slang -I common rr_pick.sv acb_rr_pick_staged.sv acb_rr_pick.sv acb_rr_arb.sv acb_find_first.sv --top fv_rr_pick -G N=4 -G GROUP=2
n5g2: read_slang -I common rr_pick.sv acb_rr_pick_staged.sv acb_rr_pick.sv acb_rr_arb.sv acb_find_first.sv --top fv_rr_pick -G N=5 -G GROUP=2
n6g2: read_slang -I common rr_pick.sv acb_rr_pick_staged.sv acb_rr_pick.sv acb_rr_arb.sv acb_find_first.sv --top fv_rr_pick -G N=6 -G GROUP=2
prep -top fv_rr_pick

[files]
rr_pick.sv
../rtl/common/acb_rr_pick_staged.sv
../rtl/common/acb_rr_pick.sv
../rtl/common/acb_rr_arb.sv
../rtl/common/acb_find_first.sv
common/acb_assert.svh ../rtl/common/acb_assert.svh
