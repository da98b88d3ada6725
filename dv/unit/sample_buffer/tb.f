dv/unit/sample_buffer/tb_sample_buffer.sv
