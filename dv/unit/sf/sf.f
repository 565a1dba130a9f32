dv/unit/sf/tb_sf_bench.sv
dv/unit/sf/tb_sf.sv
