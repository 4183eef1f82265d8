rtl/window/bfec_bch_dec.sv
rtl/window/bfec_sc_window.sv
