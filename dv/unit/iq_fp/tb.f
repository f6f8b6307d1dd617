dv/unit/iq_fp/tb_iq_fp.sv
