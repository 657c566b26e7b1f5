dv/unit/tracker/tb_edg_response.sv
