dv/unit/seq/tb_seq.sv
