dv/include/lgn_cofdm_regs_pkg.sv
dv/unit/regs/tb_regs.sv
