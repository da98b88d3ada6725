formal/lgn_agc_freeze_check.sv
formal/lgn_output_order_check.sv
formal/lgn_header_decoder_check.sv
formal/lgn_twin_binds.sv
