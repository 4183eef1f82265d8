rtl/framer/bfec_framer_shift.sv
rtl/framer/bfec_framer_corr.sv
rtl/framer/bfec_framer_pick.sv
rtl/framer/bfec_framer_slip.sv
rtl/framer/bfec_framer_lock.sv
rtl/framer/bfec_framer.sv
