dv/unit/agc/tb_agc.sv
