# HOLD AT THE INPUTS
# Read after bfec.sdc when the handoff is built alone. The data inputs are launched by output
# registers of the inner decoder, the framer and the register file. With the minimum delay of
# 20 ps from the ideal edge, hold repair put up to 25 buffers in front of the correction
# count's adder tree, because the handoff's clock reaches its registers 203 ps after the edge
# at BC at the earliest, and that tree then missed setup at WC. The minimum delay is that
# insertion less 20 ps for skew, the rule of the window parts, and each driver's own file holds
# its outputs until then. The reset copy comes from a register of bfec_top and keeps 20 ps.
set_input_delay -min 180 -clock core_clk [get_ports {i_valid i_tag* i_eos i_cw* i_llr_valid i_llr* i_cfg*}]
