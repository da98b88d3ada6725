dv/unit/fft/tb_fft.sv
