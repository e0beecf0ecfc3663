# arguments, then the libraries. Each part is an instance name of a black box in the top netlist
# and the netlist built for it.
lassign $argv out_dir top sdc top_netlist parts
set libs [lrange $argv 5 end]

foreach lib $libs {
  read_liberty $lib
}

proc read_text {path} {
  set file [open $path]
  set text [read $file]
  close $file
  return $text
}

# One module name for each part. The parts are built from one module under different
# parameters, so each netlist has its module renamed and the top's instance follows it. The
# top and its parts are written to one netlist.
set top_text [read_text $top_netlist]
set renamed {}
set index 0
foreach {instance netlist} $parts {
  set text [read_text $netlist]
  if {![regexp {(?n)^module ([A-Za-z_][A-Za-z0-9_$]*)} $text -> module]} {
    error "no module in $netlist"
  }
  set part_module "${module}_part$index"
  set escaped [string map {[ \\[ ] \\] . \\. $ \\$} $instance]
  set pattern "(?n)^(\\s*)$module\\s*(#\\(\[^\\n\]*\\))?\\s+\\\\$escaped\\s"
  if {[regsub $pattern $top_text "\\1$part_module \\\\$instance " top_text] != 1} {
    error "no instance $instance of $module in $top_netlist"
  }
  lappend renamed $netlist $module $part_module
  incr index
}

set file [open $out_dir/$top.v w]
puts -nonewline $file $top_text
unset top_text
foreach {netlist module part_module} $renamed {
  set text [read_text $netlist]
  set header [string first "module $module" $text]
  puts -nonewline $file [string range $text 0 [expr {$header - 1}]]
  puts -nonewline $file "module $part_module"
  puts -nonewline $file [string range $text [expr {$header + [string length "module $module"]}] end]
  unset text
}
close $file

read_verilog -top $top $out_dir/$top.v
link_design -as_written $top
read_sdc $sdc

report_wns
report_tns
report_wns > $out_dir/results.rpt
report_tns >> $out_dir/results.rpt
report_checks -path_count 50 > $out_dir/timing.rpt
report_checks -path_count 5000 -format end > $out_dir/endpoints.rpt
report_checks -path_count 1000000 -slack_max 0 -format end > $out_dir/failing.rpt
report_cell_usage > $out_dir/cells.rpt
report_check_types -max_fanout -max_slew -max_capacitance -violators > $out_dir/limits.rpt
