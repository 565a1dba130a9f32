[options]
mode bmc
depth 9
timeout 300

[engines]
abc bmc3

[script]
read_slang -I common acb_pkg.sv icb.sv acb_icb.sv acb_qos.sv acb_fifo.sv acb_rr_arb.sv acb_find_first.sv --top fv_icb -G NUM_SOCKETS=2 -G DEPTH=4
prep -top fv_icb

[files]
icb.sv
../rtl/acb_pkg.sv
../rtl/acb_icb.sv
../rtl/acb_qos.sv
../rtl/common/acb_fifo.sv
../rtl/common/acb_rr_arb.sv
../rtl/common/acb_find_first.sv
common/acb_assert.svh ../rtl/common/acb_assert.svh
