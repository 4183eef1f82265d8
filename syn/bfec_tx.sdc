# OUTSIDE PORTS
# Read after bfec.sdc when the transmit path is built alone. The AXI4-Stream ready and the line
# outputs are ports of bfec_top, so the neighbour outside keeps 833 ps. The AXI4-Stream inputs,
# the line ready and i_rst_n are ports of bfec_top too, and have that budget already.
set_output_delay -max 833 -clock core_clk [get_ports {o_tx_tready o_line_valid o_line_bits*}]
