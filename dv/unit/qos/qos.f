dv/unit/qos/tb_qos.sv
