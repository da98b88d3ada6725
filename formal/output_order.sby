[tasks]
order_32
order_64 : default
close_32 : default
close_64

[options]
order_32: mode prove
order_64: mode prove
order_32: depth 3
order_64: depth 3
close_32: mode prove
close_64: mode prove
close_32: depth 1
close_64: depth 1

[engines]
order_32: smtbmc yices
order_64: smtbmc yices
close_32: smtbmc bitwuzla
close_64: smtbmc bitwuzla

[script]
order_32: read_slang -D SYNTHESIS -D FORMAL -G LOG2N=5 lgn_pkg.sv lgn_output.sv lgn_output_formal.sv --top lgn_output_formal
order_64: read_slang -D SYNTHESIS -D FORMAL -G LOG2N=6 lgn_pkg.sv lgn_output.sv lgn_output_formal.sv --top lgn_output_formal
close_32: read_slang -D SYNTHESIS -D FORMAL -D OUTPUT_CLOSE -G LOG2N=5 lgn_pkg.sv lgn_output.sv lgn_output_formal.sv --top lgn_output_formal
close_64: read_slang -D SYNTHESIS -D FORMAL -D OUTPUT_CLOSE -G LOG2N=6 lgn_pkg.sv lgn_output.sv lgn_output_formal.sv --top lgn_output_formal
prep -top lgn_output_formal

[files]
../rtl/lgn_pkg.sv
../rtl/control/lgn_output.sv
lgn_output_formal.sv
