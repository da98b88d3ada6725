dv/unit/xcorr/tb_xcorr.sv
