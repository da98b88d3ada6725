+incdir+dv/top
dv/include/lgn_cofdm_regs_pkg.sv
dv/top/lgn_tb_if.sv
dv/top/lgn_tb_regs.sv
dv/top/lgn_tb_pkg.sv
dv/top/lgn_tb_random_pkg.sv
dv/top/lgn_mer_probe.sv
dv/top/lgn_drift_probe.sv
dv/top/lgn_budget_probe.sv
dv/top/lgn_stage_probe.sv
dv/top/lgn_stage_check.sv
dv/top/lgn_lock_check.sv
formal/lgn_frame_order_check.sv
formal/lgn_frame_order_bind.sv
dv/top/lgn_front_monitor.sv
dv/top/tb_top.sv
dv/top/lgn_port_record.sv
