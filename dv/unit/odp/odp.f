dv/unit/odp/tb_odp.sv
