dv/unit/control/tb_extent_table.sv
