# arguments, parameters as a list of name=value and black boxes as a list of module names
lassign $argv out_dir top parameters file_list sdc dont_use boxes
set libs [lrange $argv 7 end]

foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use
set_thread_count 2

# registers keep the polarity of the source for the equivalence check
set_design_rules -same_polarity
set_reset_inputs rst_n

# sources from the file list
set files {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line]} {
    lappend files $line
  }
}
close $list_file

set read_args {}
foreach parameter $parameters {
  lappend read_args -parameter $parameter
}
foreach box $boxes {
  lappend read_args -blackbox $box
}
# modules kept in place for a diagnostic run, so that paths can be followed through their pins
if {[info exists ::env(SYNTH_KEEP_MODULES)] && [string trim $::env(SYNTH_KEEP_MODULES)] ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP_MODULES)
}

read_rtl -top $top {*}$read_args -ignore_assertions {*}$files

# Registers named *_copy_*_q are copies that split the load of one value between groups of
# readers. They are kept apart, since merging them would put the whole load back on one flop.
set copies [get_cells -quiet -hierarchical {*_copy_*_q*}]
if {[llength $copies] > 0} {
  set_dont_touch $copies
}

read_sdc $sdc
synthesize -stages $out_dir/stages

report_results
report_results > $out_dir/results.rpt
report_checks -path_count 50 > $out_dir/timing.rpt
report_checks -path_count 5000 -format end > $out_dir/endpoints.rpt
report_checks -path_count 1000000 -slack_max 0 -format end > $out_dir/failing.rpt
report_cell_usage > $out_dir/cells.rpt
report_check_types -max_fanout -max_slew -max_capacitance -violators > $out_dir/limits.rpt
write_netlist $out_dir/$top.v

# every copy must still have a register of its own
set kept [llength [get_cells -quiet -hierarchical {*_copy_*_q*}]]
puts "register copies: [llength $copies] in the source, $kept in the netlist"
if {$kept < [llength $copies]} {
  error "register copies were merged: [llength $copies] in the source, $kept in the netlist"
}
