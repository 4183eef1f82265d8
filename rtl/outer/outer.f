rtl/outer/bfec_outer_pkg.sv
rtl/outer/bfec_outer_rsqrt.sv
rtl/outer/bfec_outer_log.sv
rtl/outer/bfec_outer_syn.sv
rtl/outer/bfec_outer_kes.sv
rtl/outer/bfec_outer_affine.sv
rtl/outer/bfec_outer_locate.sv
rtl/outer/bfec_outer_dec.sv
