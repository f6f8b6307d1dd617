dv/unit/rat/tb_rat.sv
