dv/unit/cnt/tb_cnt.sv
