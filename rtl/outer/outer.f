rtl/outer/bfec_outer_dec.sv
