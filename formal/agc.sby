[tasks]
in10
in16

[options]
mode prove

[engines]
abc pdr

[script]
in10: read_slang -D SYNTHESIS -D FORMAL -G IN_W=10 lgn_pkg.sv lgn_agc_level.sv lgn_agc.sv lgn_agc_formal.sv --top lgn_agc_formal
in16: read_slang -D SYNTHESIS -D FORMAL -G IN_W=16 lgn_pkg.sv lgn_agc_level.sv lgn_agc.sv lgn_agc_formal.sv --top lgn_agc_formal
prep -top lgn_agc_formal

[files]
../rtl/lgn_pkg.sv
../rtl/frontend/lgn_agc_level.sv
../rtl/frontend/lgn_agc.sv
lgn_agc_formal.sv
