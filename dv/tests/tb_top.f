+incdir+dv/env
+incdir+dv/tests
dv/env/acb_die_if.sv
dv/env/acb_link_if.sv
dv/env/acb_env_pkg.sv
dv/tests/acb_test_pkg.sv
dv/tests/tb_top.sv
