dv/unit/icb/tb_icb.sv
