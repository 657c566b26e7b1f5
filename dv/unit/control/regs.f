dv/unit/control/tb_regs.sv
