[tasks]
s2
s3

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
s2: read_slang -I common acb_pkg.sv icb_home.sv acb_icb_home.sv --top fv_icb_home -G NUM_SOCKETS=2
s3: read_slang -I common acb_pkg.sv icb_home.sv acb_icb_home.sv --top fv_icb_home -G NUM_SOCKETS=3
prep -top fv_icb_home

[files]
icb_home.sv
../rtl/acb_pkg.sv
../rtl/acb_icb_home.sv
common/acb_assert.svh ../rtl/common/acb_assert.svh
