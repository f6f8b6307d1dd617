dv/unit/iq_mem/tb_iq_mem.sv
