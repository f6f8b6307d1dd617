dv/unit/freelist/tb_freelist.sv
