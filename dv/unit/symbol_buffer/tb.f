dv/unit/symbol_buffer/tb_symbol_buffer.sv
