dv/unit/burst_arbiter/tb_burst_arbiter.sv
