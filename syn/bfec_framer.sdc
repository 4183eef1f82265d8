# HOLD AT THE OUTPUTS
# Read after bfec.sdc when the framer is built alone. The handoff takes the LLR words with a
# minimum input delay of 180 ps (bfec_handoff.sdc), so they hold until then.
set_output_delay -min -170 -clock core_clk [get_ports {o_valid o_llr*}]
