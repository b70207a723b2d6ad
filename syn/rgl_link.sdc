# CLOCK
# Times are in ps, the unit of the ASAP7 libraries. 437.5 MHz is
# 2285.7143 ps; the period is written as a plain number, rounded down, because
# the flow reads clk_period from this line as text.
set clk_period 2285.714
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGETS
# Logic outside the block takes up to a fifth of the period on each side.
# The least input delay is the clock-to-output time of a flop at the fast
# corner. The hold time of the flops that outputs feed is taken as zero.
# A unit laid out on its own gets the same budgets on its ports.
set io_max [expr {0.2 * $clk_period}]
set in_min 30
set out_min 0
set inputs [delete_from_list [all_inputs] [get_ports clk]]

# The flops on the far side of every port share this block's clock tree, so
# port delays count from the clock at one of our own flops. Counted from the
# ideal edge, each input register missed hold by the tree's insertion delay
# (some 110 ps after clock tree synthesis) and took a hold buffer.
set reference [lindex [all_registers -clock_pins] 0]

set_input_delay -clock clk -reference_pin $reference -max $io_max $inputs
set_input_delay -clock clk -reference_pin $reference -min $in_min $inputs
set_output_delay -clock clk -reference_pin $reference -max $io_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $out_min [all_outputs]

# RESET
# rst_n reaches every control register through one net that stays unbuffered
# until placement builds its buffer tree, so its paths are left untimed in
# synthesis and placement. time_reset.tcl takes this exception back before
# clock tree synthesis, and the layout times rst_n from there to the end.
set_false_path -from [get_ports rst_n]
