dv/unit/iq_int/tb_iq_int.sv
