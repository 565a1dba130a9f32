[options]
mode cover
depth 20
timeout 1200
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I common acb_pkg.sv snp_hold.sv acb_snp.sv acb_snp_gather.sv acb_snp_die.sv acb_snp_evict.sv acb_snp_sched.sv acb_snp_prune.sv acb_snp_hold.sv acb_cnt_timer.sv acb_find_first.sv acb_onehot_mux.sv acb_rr_pick.sv acb_rr_pick_staged.sv acb_rr_arb.sv --top fv_snp_hold
prep -top fv_snp_hold

[files]
snp_hold.sv
../rtl/acb_pkg.sv
../rtl/acb_snp.sv
../rtl/acb_snp_gather.sv
../rtl/acb_snp_die.sv
../rtl/acb_snp_evict.sv
../rtl/acb_snp_sched.sv
../rtl/acb_snp_prune.sv
../rtl/acb_snp_hold.sv
../rtl/acb_cnt_timer.sv
../rtl/common/acb_find_first.sv
../rtl/common/acb_onehot_mux.sv
../rtl/common/acb_rr_pick.sv
../rtl/common/acb_rr_pick_staged.sv
../rtl/common/acb_rr_arb.sv
common/acb_assert.svh ../rtl/common/acb_assert.svh
