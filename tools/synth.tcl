# ARGUMENTS
# UNITS names the modules kept whole for the per-unit split, or is "-"
# BUILD_UNCERTAINTY is the setup uncertainty in ps that the build aims at, or "-"
# REPORT_UNITS names the modules whose worst endpoint the flat build reports
lassign $argv top file_list sdc netlist threads units build_uncertainty report_units
set libs [lrange $argv 8 end]

# FILE LISTS
proc read_list {path} {
  set files {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend files {*}[read_list [string trim [string range $line 3 end]]]
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

# LIBRARIES AND CELLS
set_thread_count $threads
read_liberty {*}$libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity

# DESIGN
read_rtl -top $top {*}[read_list $file_list]
if {$units ne "-"} {
  set_keep_hierarchy {*}$units
}
read_sdc $sdc

# BUILD AND REPORTS
# The build aims at the larger uncertainty, and the reports time against the
# constraints as written.
if {$build_uncertainty ne "-"} {
  set_clock_uncertainty -setup $build_uncertainty [all_clocks]
}
synthesize
if {$build_uncertainty ne "-"} {
  read_sdc $sdc
}
puts "=== RESULTS"
report_results
if {$units ne "-"} {
  puts "=== CELLS BY MODULE"
  report_cell_usage
} else {
  puts "=== IDEAL CLOCK ENDPOINTS"
  report_checks -path_count 5000 -slack_max 0 -format end
  puts "=== IDEAL CLOCK WORST ENDPOINTS"
  report_checks -path_count 20 -format end
  puts "=== IDEAL CLOCK WORST ENDPOINT BY UNIT"
  foreach unit $report_units {
    set instance "u_[string range $unit 4 end]"
    puts "Unit $instance"
    report_checks -path_count 1 -format end -to "$instance.*"
  }
  puts "=== IDEAL CLOCK WORST PATH"
  report_checks -path_count 3 -format full
  puts "=== ESTIMATE"
  report_estimate -path_count 4
}
write_netlist $netlist
