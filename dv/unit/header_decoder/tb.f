dv/unit/header_decoder/tb_header_decoder.sv
