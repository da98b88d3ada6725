[tasks]
symbols_32 symbols default
joint_32 joint default
symbols_cover_32 symbols
joint_cover_32 joint
lost_close_32 symbols default

[options]
symbols_32: mode bmc
symbols_32: depth 26
joint_32: mode bmc
joint_32: depth 26
symbols_cover_32: mode cover
symbols_cover_32: depth 26
joint_cover_32: mode cover
joint_cover_32: depth 28
lost_close_32: mode bmc
lost_close_32: depth 40

[engines]
symbols_32: abc bmc3
joint_32: abc bmc3
symbols_cover_32: smtbmc yices
joint_cover_32: smtbmc yices
lost_close_32: smtbmc yices

[script]
symbols_32: read_slang -D SYNTHESIS -D FORMAL -G LOG2N=5 lgn_pkg.sv lgn_seq_flush.sv lgn_seq_slots.sv lgn_pass_scheduler.sv lgn_sched_env.sv lgn_sched_symbol_formal.sv --top lgn_sched_symbol_formal
symbols_cover_32: read_slang -D SYNTHESIS -D FORMAL -D SCHED_ORDER_COVER -G LOG2N=5 lgn_pkg.sv lgn_seq_flush.sv lgn_seq_slots.sv lgn_pass_scheduler.sv lgn_sched_env.sv lgn_sched_symbol_formal.sv --top lgn_sched_symbol_formal
lost_close_32: read_slang -D SYNTHESIS -D FORMAL -D SCHED_ORDER_WITNESS -G LOG2N=5 lgn_pkg.sv lgn_seq_flush.sv lgn_seq_slots.sv lgn_pass_scheduler.sv lgn_sched_env.sv lgn_sched_symbol_formal.sv --top lgn_sched_symbol_formal
symbols: prep -top lgn_sched_symbol_formal
joint_32: read_slang -D SYNTHESIS -D FORMAL -G LOG2N=5 lgn_pkg.sv lgn_seq_flush.sv lgn_seq_slots.sv lgn_pass_scheduler.sv lgn_output.sv lgn_sched_env.sv lgn_sched_order_formal.sv --top lgn_sched_order_formal
joint_cover_32: read_slang -D SYNTHESIS -D FORMAL -D SCHED_ORDER_COVER -G LOG2N=5 lgn_pkg.sv lgn_seq_flush.sv lgn_seq_slots.sv lgn_pass_scheduler.sv lgn_output.sv lgn_sched_env.sv lgn_sched_order_formal.sv --top lgn_sched_order_formal
joint: prep -top lgn_sched_order_formal

[files]
../rtl/lgn_pkg.sv
../rtl/control/lgn_seq_flush.sv
../rtl/control/lgn_seq_slots.sv
../rtl/control/lgn_pass_scheduler.sv
../rtl/control/lgn_output.sv
lgn_sched_env.sv
lgn_sched_order_formal.sv
lgn_sched_symbol_formal.sv
