dv/unit/common/tb_common.sv
