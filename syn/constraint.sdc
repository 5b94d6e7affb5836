# =============================================================================
# constraint.sdc : 350 MHz controller clock, ASAP7 units (ps)
# =============================================================================

set clk_period 2857
create_clock -name core_clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

set in_ports  [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set out_ports [all_outputs]

# Port budgets: the upstream fabric and the PHY register both sides. In a unit
# layout the same fixed budget stands for the neighbouring units, which does
# not hold for a path through several units in one cycle, so make pnr times
# the placed whole small build as well.
set_input_delay  -max 600 -clock core_clk $in_ports
set_output_delay -max 600 -clock core_clk $out_ports
set_output_delay -min 50  -clock core_clk $out_ports

# An input delay counts from the ideal edge while the unit's flops see the
# propagated clock. The minimum is therefore counted from the clock pin of one
# of the unit's own flip-flops, which gives the launch its insertion delay at
# each corner, so that hold repair fixes only real paths. A fixed value cannot
# do this, because the insertion delay after clock tree synthesis ran from
# 77 ps (hz_refresh, BC) to 220 ps (hz_bank_timing, WC) and is larger again in
# the deeper tree of hz_axi_front. The reference flop can lie up to the tree's
# skew (38 ps at WC in hz_bank_timing) after the real driver, which is taken
# to be covered by the clock uncertainty. The reference pin is kept per port,
# so the maximum of 600 ps counts from it as well.
set launch_pin [lindex [get_pins -of_objects \
  [get_cells -filter "ref_name=~DFFH*" [all_registers -edge_triggered -cells]] -filter "name==CLK"] 0]
set_input_delay -min 50 -clock core_clk -reference_pin $launch_pin $in_ports
