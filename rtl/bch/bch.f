rtl/bch/bfec_bch_pkg.sv
rtl/bch/bfec_bch_dec.sv
