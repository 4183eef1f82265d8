rtl/tx/bfec_tx_pkg.sv
rtl/tx/bfec_tx_feed.sv
rtl/tx/bfec_tx_gear.sv
rtl/tx/bfec_tx_outer.sv
rtl/tx/bfec_tx_frame.sv
rtl/tx/bfec_tx_sc_enc.sv
rtl/tx/bfec_ldpc_enc.sv
rtl/tx/bfec_tx_buf.sv
rtl/tx/bfec_tx.sv
