# OUTSIDE PORTS
# Read after bfec.sdc for bfec_top. The neighbour outside the block keeps 833 ps of the
# period on every port, so outputs leave by 1,200 ps. Inputs already have that budget.
set_output_delay -max 833 -clock core_clk [all_outputs]
