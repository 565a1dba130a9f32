[options]
mode cover
depth 16
timeout 300
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I common acb_pkg.sv sf.sv acb_sf.sv acb_sf_port.sv acb_sf_vb.sv acb_sf_bank.sv acb_ram_sp.sv acb_find_first.sv acb_find_first_pipe.sv --top fv_sf
prep -top fv_sf

[files]
sf.sv
../rtl/acb_pkg.sv
../rtl/acb_sf.sv
../rtl/acb_sf_port.sv
../rtl/acb_sf_vb.sv
../rtl/acb_sf_bank.sv
../rtl/common/acb_ram_sp.sv
../rtl/common/acb_find_first.sv
../rtl/common/acb_find_first_pipe.sv
common/acb_assert.svh ../rtl/common/acb_assert.svh
