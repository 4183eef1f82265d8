set clock_period 2083 ;# ps, the time unit of the ASAP7 libraries
create_clock -name core_clk -period $clock_period [get_ports i_clk]
# Jitter and margin count against setup only. Hold keeps 10 ps for skew that the
# extraction misses, because launch and capture share one edge.
set setup_uncertainty 50
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clk]
set_clock_uncertainty -hold 10 [get_clocks core_clk]

# PORT BUDGETS
# A path between two units has the period less the setup uncertainty, 2,033 ps from the edge
# at the slow corner: 733 ps in the driving unit, 100 ps of wire and 1,200 ps in the
# receiving unit. Ports of bfec_top face the neighbour outside the block, which keeps 40% of
# the period, and so do the unit ports wired straight to them (their unit's own file, named
# in syn/modules.mk).
#
#   port                   input delay   output delay   time inside, in / out
#   between units              833          1,300           1,200 / 733
#   facing the outside         833            833           1,200 / 1,200
#
# The paths take registered copies of the synchronous reset, and only the register file and
# a few port gates see i_rst_n itself, so it is budgeted like data.
set driver_time 733
set wire_time 100
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max [expr {$driver_time + $wire_time}] -clock core_clk $data_inputs
set_output_delay -max [expr {$clock_period - $setup_uncertainty - $driver_time}] -clock core_clk $data_outputs

# The receiver takes its inputs as changing no earlier than 20 ps after the edge. The hold
# check at an output adds the 10 ps of uncertainty, so -10 ps holds every output to 20 ps.
set_input_delay -min 20 -clock core_clk $data_inputs
set_output_delay -min -10 -clock core_clk $data_outputs

# DRIVERS AND LOADS
# A neighbour's output leaves through a buffer of the slow library, so inputs see its slew.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
# An output drives three buffer inputs of about 0.5 fF and 20 um of wire at 0.17 fF/um (fF).
set_load 5 $data_outputs
