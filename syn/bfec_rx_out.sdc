# OUTSIDE PORTS
# Read after bfec.sdc when the output stage is built alone. The AXI4-Stream outputs are ports
# of bfec_top, so the neighbour outside keeps 833 ps. The ready and the macro enable (i_rst_n
# of bfec_top) are ports of bfec_top too, and have that budget already.
set_output_delay -max 833 -clock core_clk [get_ports {o_tdata* o_tkeep* o_tlast o_tuser}]

# The valid passes an AND with the output stage's reset copy in bfec_top, so it leaves 100 ps
# earlier for that gate and its wire.
set_output_delay -max 933 -clock core_clk [get_ports {o_tvalid}]
