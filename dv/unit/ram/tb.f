dv/unit/ram/tb_edg_ram.sv
