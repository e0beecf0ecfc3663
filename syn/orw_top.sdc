current_design orw_top

# times in ps, the unit of the ASAP7 libraries
set clk_period 2600
set io_max [expr {0.2 * $clk_period}]
set io_min 25

create_clock -name clk -period $clk_period [get_ports clk]

# Setup keeps 1% of the period for the jitter of the SM clock and, while clocks are ideal, 50 ps
# more for the skew of the tree that layout builds. Layout takes the skew allowance off once the
# tree is timed (syn/propagated_clock.tcl). Hold keeps 10 ps for the spread of clock arrival
# between the two ends of a short path that the extracted tree does not show.
set clock_jitter [expr {0.01 * $clk_period}]
set skew_allowance 50
set hold_margin 10
set_clock_uncertainty -setup [expr {$clock_jitter + $skew_allowance}] [get_clocks clk]
set_clock_uncertainty -hold $hold_margin [get_clocks clk]

# Wide nets are buffered in synthesis as layout buffers them, so that the netlists are timed with
# their trees. The stock flow sets no fan-out limit, so 10 loads is taken, the customary default of
# the open flows, and the transition limit is the 320 ps of the ASAP7 libraries that repair holds.
set_max_fanout 10 [current_design]
set_max_transition 320 [current_design]

set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# rst_n is released by the reset synchronizer of the SM clock domain outside this block, and its
# recovery and removal are timed there on the buffered reset tree. The net has no buffers here
# until placement, so timing it would only show its fan-out.
set_false_path -from [get_ports rst_n]
