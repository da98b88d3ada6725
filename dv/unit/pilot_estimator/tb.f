dv/unit/pilot_estimator/tb_pilot_estimator.sv
