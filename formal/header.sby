[tasks]
good_32 : default
good_512 : default
distance_32
reach_32
first_32
first_512

[options]
good_32: mode bmc
good_32: depth 90
good_512: mode bmc
good_512: depth 110
reach_32: mode cover
reach_32: depth 70
distance_32: mode bmc
distance_32: depth 70
first_32: mode bmc
first_32: depth 90
first_32: expect fail
first_512: mode bmc
first_512: depth 110
first_512: expect fail

[engines]
good_32: abc bmc3
good_512: abc bmc3
reach_32: smtbmc yices
distance_32: abc bmc3
first_32: abc bmc3
first_512: abc bmc3

[script]
good_32: read_slang -D SYNTHESIS -D FORMAL -G LOG2N=5 lgn_pkg.sv lgn_bch_tables_pkg.sv lgn_bch_pkg.sv lgn_hdr_combiner_free.sv lgn_bch_remainder.sv lgn_bch_sibm.sv lgn_bch_chien.sv lgn_header_decoder.sv lgn_header_decoder_check.sv lgn_header_formal.sv --top lgn_header_formal
good_512: read_slang -D SYNTHESIS -D FORMAL -G LOG2N=9 lgn_pkg.sv lgn_bch_tables_pkg.sv lgn_bch_pkg.sv lgn_hdr_combiner_free.sv lgn_bch_remainder.sv lgn_bch_sibm.sv lgn_bch_chien.sv lgn_header_decoder.sv lgn_header_decoder_check.sv lgn_header_formal.sv --top lgn_header_formal
first_32: read_slang -D SYNTHESIS -D FORMAL -D HEADER_FIRST -G LOG2N=5 lgn_pkg.sv lgn_bch_tables_pkg.sv lgn_bch_pkg.sv lgn_hdr_combiner_free.sv lgn_bch_remainder.sv lgn_bch_sibm.sv lgn_bch_chien.sv lgn_header_decoder.sv lgn_header_decoder_check.sv lgn_header_formal.sv --top lgn_header_formal
first_512: read_slang -D SYNTHESIS -D FORMAL -D HEADER_FIRST -G LOG2N=9 lgn_pkg.sv lgn_bch_tables_pkg.sv lgn_bch_pkg.sv lgn_hdr_combiner_free.sv lgn_bch_remainder.sv lgn_bch_sibm.sv lgn_bch_chien.sv lgn_header_decoder.sv lgn_header_decoder_check.sv lgn_header_formal.sv --top lgn_header_formal
reach_32: read_slang -D SYNTHESIS -D FORMAL -G LOG2N=5 lgn_pkg.sv lgn_bch_tables_pkg.sv lgn_bch_pkg.sv lgn_hdr_combiner_free.sv lgn_bch_remainder.sv lgn_bch_sibm.sv lgn_bch_chien.sv lgn_header_decoder.sv lgn_header_decoder_check.sv lgn_header_formal.sv --top lgn_header_formal
distance_32: read_slang -D SYNTHESIS -D FORMAL -D HEADER_DISTANCE -G LOG2N=5 lgn_pkg.sv lgn_bch_tables_pkg.sv lgn_bch_pkg.sv lgn_hdr_combiner_free.sv lgn_bch_remainder.sv lgn_bch_sibm.sv lgn_bch_chien.sv lgn_header_decoder.sv lgn_header_decoder_check.sv lgn_header_formal.sv --top lgn_header_formal
prep -top lgn_header_formal
flatten
cutpoint w:u_decoder.degree w:u_decoder.overflow w:u_decoder.root
opt_clean

[files]
../rtl/lgn_pkg.sv
../rtl/header/lgn_bch_tables_pkg.sv
../rtl/header/lgn_bch_pkg.sv
lgn_hdr_combiner_free.sv
../rtl/header/lgn_bch_remainder.sv
../rtl/header/lgn_bch_sibm.sv
../rtl/header/lgn_bch_chien.sv
../rtl/header/lgn_header_decoder.sv
lgn_header_decoder_check.sv
lgn_header_formal.sv
