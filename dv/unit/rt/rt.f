dv/unit/rt/tb_rt.sv
