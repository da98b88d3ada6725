dv/unit/freq_recovery/tb_freq_recovery.sv
