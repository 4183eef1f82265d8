rtl/ldpc/bfec_ldpc_dec.sv
