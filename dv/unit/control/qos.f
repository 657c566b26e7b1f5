dv/unit/control/tb_qos.sv
