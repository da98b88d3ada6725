dv/unit/ram/ram_checker.sv
dv/unit/ram/tb_ram.sv
