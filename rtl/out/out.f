rtl/out/bfec_rx_out_pkg.sv
rtl/out/bfec_rx_out_gather.sv
rtl/out/bfec_rx_out_buf.sv
rtl/out/bfec_rx_out_res.sv
rtl/out/bfec_rx_out_chk.sv
rtl/out/bfec_rx_out_axi.sv
rtl/out/bfec_rx_out.sv
