# From clock tree synthesis on, the skew of the tree is timed, so the setup uncertainty of the
# constraints drops its skew allowance and keeps the jitter of 1% of the period.
foreach clock [all_clocks] {
  set_clock_uncertainty -setup [expr {0.01 * [get_property $clock period]}] $clock
}
