[tasks]
i4r1f1d1
i4r1f1d3
i5r2f2d3
i6r3f2d2

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
i4r1f1d1: read_slang -I common credit.sv acb_credit_counter.sv acb_credit_return.sv --top fv_credit -G INIT=4 -G RET_W=1 -G FREE_W=1 -G DELAY=1
i4r1f1d3: read_slang -I common credit.sv acb_credit_counter.sv acb_credit_return.sv --top fv_credit -G INIT=4 -G RET_W=1 -G FREE_W=1 -G DELAY=3
i5r2f2d3: read_slang -I common credit.sv acb_credit_counter.sv acb_credit_return.sv --top fv_credit -G INIT=5 -G RET_W=2 -G FREE_W=2 -G DELAY=3
i6r3f2d2: read_slang -I common credit.sv acb_credit_counter.sv acb_credit_return.sv --top fv_credit -G INIT=6 -G RET_W=3 -G FREE_W=2 -G DELAY=2
prep -top fv_credit

[files]
credit.sv
../rtl/common/acb_credit_counter.sv
../rtl/common/acb_credit_return.sv
common/acb_assert.svh ../rtl/common/acb_assert.svh
