dv/unit/snp_hold/tb_snp_hold.sv
