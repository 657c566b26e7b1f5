dv/unit/ingress/tb_edg_ingress.sv
