dv/unit/input_pair/tb_input_pair.sv
