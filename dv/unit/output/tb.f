dv/unit/output/tb_output.sv
