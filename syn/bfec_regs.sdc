# OUTSIDE PORTS
# Read after bfec.sdc when the register file is built alone. The APB outputs and the interrupt
# are ports of bfec_top, so the neighbour outside keeps 833 ps. The APB inputs and i_rst_n are
# ports of bfec_top too, and have that budget already.
set_output_delay -max 833 -clock core_clk [get_ports {o_pready o_prdata* o_pslverr o_irq}]

# The next RX_EN runs from the APB write straight into the register out_rx_en_r of bfec_top,
# with no logic on the way, so it gets 100 ps of wire and about 50 ps for that register's
# setup instead of a unit's 1,200 ps. The 733 ps of the unit budget cannot be met, because
# the APB inputs arrive at 833 ps.
set_output_delay -max 150 -clock core_clk [get_ports {o_rx_en_nxt}]

# The handoff takes the configuration with a minimum input delay of 180 ps
# (bfec_handoff.sdc), so it holds until then.
set_output_delay -min -170 -clock core_clk [get_ports {o_rx_cfg*}]
