# HOLD AT THE OUTPUTS
# Read after bfec.sdc when the inner decoder is built alone. The handoff takes these outputs
# with a minimum input delay of 180 ps (bfec_handoff.sdc), so they hold until then.
set_output_delay -min -170 -clock core_clk [all_outputs]
