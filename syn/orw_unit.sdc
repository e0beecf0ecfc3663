# times in ps, the unit of the ASAP7 libraries
set clk_period 2600
set io_max [expr {0.2 * $clk_period}]
set io_min 25

create_clock -name clk -period $clk_period [get_ports clk]

# A unit's ports meet other units of the block, which leave it the same share of the period at
# each side as the block leaves its own ports.
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]

# The register file's inputs go straight to macro pins and come from write-back and collector
# flops on the same clock tree as its macros. They are timed from the clock at a macro's clock pin,
# because against the ideal clock the 25 ps minimum misses hold by the whole tree insertion delay.
set bank_clocks [get_pins -quiet g_bank*u_macro/clk]
if {[llength $bank_clocks] > 0} {
  set bank_clock [lindex $bank_clocks 0]
  set_input_delay -max $io_max -clock clk -reference_pin $bank_clock [all_inputs -no_clocks]
  set_input_delay -min $io_min -clock clk -reference_pin $bank_clock [all_inputs -no_clocks]
}
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# rst_n is released by the reset synchronizer outside the block, and its recovery and removal are
# timed there on the buffered reset tree.
set_false_path -from [get_ports rst_n]
