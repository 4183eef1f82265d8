rtl/common/bfec_pkg.sv
rtl/common/bfec_gf_pkg.sv
rtl/common/bfec_ldpc_pkg.sv
rtl/common/bfec_ram_sp.sv
