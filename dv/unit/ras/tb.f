dv/unit/ras/tb_ras.sv
