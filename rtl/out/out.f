rtl/out/bfec_rx_out.sv
