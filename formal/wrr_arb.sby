[tasks]
n2w2
n3w2
n4w1
n2w4

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
n2w2: read_slang -I common wrr_arb.sv acb_wrr_arb.sv acb_find_first.sv acb_onehot_mux.sv --top fv_wrr_arb -G N=2 -G WEIGHT_W=2
n3w2: read_slang -I common wrr_arb.sv acb_wrr_arb.sv acb_find_first.sv acb_onehot_mux.sv --top fv_wrr_arb -G N=3 -G WEIGHT_W=2
n4w1: read_slang -I common wrr_arb.sv acb_wrr_arb.sv acb_find_first.sv acb_onehot_mux.sv --top fv_wrr_arb -G N=4 -G WEIGHT_W=1
n2w4: read_slang -I common wrr_arb.sv acb_wrr_arb.sv acb_find_first.sv acb_onehot_mux.sv --top fv_wrr_arb -G N=2 -G WEIGHT_W=4
prep -top fv_wrr_arb

[files]
wrr_arb.sv
../rtl/common/acb_wrr_arb.sv
../rtl/common/acb_find_first.sv
../rtl/common/acb_onehot_mux.sv
common/acb_assert.svh ../rtl/common/acb_assert.svh
