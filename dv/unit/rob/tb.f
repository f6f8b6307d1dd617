dv/unit/rob/tb_rob.sv
