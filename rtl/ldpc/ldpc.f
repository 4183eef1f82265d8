rtl/ldpc/bfec_ldpc_dec_pkg.sv
rtl/ldpc/bfec_ldpc_delay.sv
rtl/ldpc/bfec_ldpc_syndrome.sv
rtl/ldpc/bfec_ldpc_cnu.sv
rtl/ldpc/bfec_ldpc_layer.sv
rtl/ldpc/bfec_ldpc_codeword.sv
rtl/ldpc/bfec_ldpc_dec.sv
