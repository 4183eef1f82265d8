rtl/framer/bfec_framer.sv
