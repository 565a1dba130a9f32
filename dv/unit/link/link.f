dv/unit/link/tb_link.sv
