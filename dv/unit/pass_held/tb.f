dv/unit/pass_pipeline/pass_model_pkg.sv
dv/unit/pass_pipeline/tb_pass_env.sv
dv/unit/pass_held/tb_pass_held.sv
