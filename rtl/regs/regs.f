rtl/regs/bfec_regs_map_pkg.sv
rtl/regs/bfec_regs_cnt.sv
rtl/regs/bfec_regs_ber.sv
rtl/regs/bfec_regs.sv
