dv/unit/home/tb_home.sv
