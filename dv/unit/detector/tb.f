dv/unit/detector/tb_detector.sv
