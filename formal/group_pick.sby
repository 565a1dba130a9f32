[tasks]
n2p1
n3p2
n4p2

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
n2p1: read_slang -I common group_pick.sv acb_group_pick.sv acb_rr_pick_staged.sv acb_rr_pick.sv acb_rr_arb.sv acb_find_first.sv --top fv_group_pick -G N=2 -G PASS_LIMIT=1
n3p2: read_slang -I common group_pick.sv acb_group_pick.sv acb_rr_pick_staged.sv acb_rr_pick.sv acb_rr_arb.sv acb_find_first.sv --top fv_group_pick -G N=3 -G PASS_LIMIT=2
n4p2: read_slang -I common group_pick.sv acb_group_pick.sv acb_rr_pick_staged.sv acb_rr_pick.sv acb_rr_arb.sv acb_find_first.sv --top fv_group_pick -G N=4 -G PASS_LIMIT=2
prep -top fv_group_pick

[files]
group_pick.sv
../rtl/common/acb_group_pick.sv
../rtl/common/acb_rr_pick_staged.sv
../rtl/common/acb_rr_pick.sv
../rtl/common/acb_rr_arb.sv
../rtl/common/acb_find_first.sv
common/acb_assert.svh ../rtl/common/acb_assert.svh
