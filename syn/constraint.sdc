# =============================================================================
# constraint.sdc : 350 MHz controller clock, ASAP7 units (ps)
# =============================================================================

set clk_period 2857
create_clock -name core_clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

set in_ports  [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set out_ports [all_outputs]

# Port budgets: the upstream fabric and the PHY register both sides
set_input_delay  -max 600 -clock core_clk $in_ports
set_output_delay -max 600 -clock core_clk $out_ports
set_output_delay -min 50  -clock core_clk $out_ports

# In a unit layout every input comes from a flop on the same clock tree, but
# the input delay counts from the ideal edge while the unit's flops see the
# propagated clock. The minimum therefore adds 70 ps of launch insertion delay,
# so that hold repair fixes only real paths. The smallest unit tree gave 144
# to 166 ps at WC and 77 to 92 ps at BC after clock tree synthesis, so 70 ps
# stays below the least insertion delay of the fast corner.
set launch_insertion_min 70
set_input_delay  -min [expr {50 + $launch_insertion_min}] -clock core_clk $in_ports
