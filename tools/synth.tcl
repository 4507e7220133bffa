# ARGUMENTS
# UNITS names the modules kept whole for the per-unit split, or is "-"
# BUILD_UNCERTAINTY is the setup uncertainty in ps that the build aims at, or "-"
# REPORT_INSTANCES names the instances whose worst endpoint the flat build reports
lassign $argv top file_list sdc netlist threads units build_uncertainty report_instances
set libs [lrange $argv 8 end]

# FILE LISTS
# A "-G" line of a file list sets a parameter of the top level.
proc read_list {path files_name parameters_name} {
  upvar $files_name files $parameters_name parameters
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      read_list [string trim [string range $line 3 end]] files parameters
    } elseif {[string match "-G*" $line]} {
      lappend parameters -parameter [string range $line 2 end]
    } else {
      lappend files $line
    }
  }
  close $channel
}

# LIBRARIES AND CELLS
set_thread_count $threads
read_liberty {*}$libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity

# DESIGN
set files {}
set parameters {}
read_list $file_list files parameters
read_rtl -top $top {*}$parameters {*}$files
if {$units ne "-"} {
  set_keep_hierarchy {*}$units
}
read_sdc $sdc

# KEPT INSTANCES
# Instances are looked up before the build, so that a unit which synthesis
# folds away is reported as an error rather than left out of the split.
set kept {}
if {$units ne "-"} {
  foreach unit $units {
    set found [get_cells -hierarchical -quiet -filter "ref_name == $unit" *]
    if {[llength $found] == 0} {
      error "no instance of $unit"
    }
    foreach cell $found {
      dict set kept [get_full_name $cell] $unit
    }
  }
}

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

# CELLS BY UNIT
# Cells of kept instances are named by their path with "/" at each kept border,
# so the part before the last "/" is the instance that holds the cell.
proc macro_bits {name} {
  if {![regexp {_([0-9]+)x([0-9]+)$} $name -> words width]} {
    error "no size in the macro name $name"
  }
  return [expr {$words * $width}]
}

# Names hold brackets, so paths are compared as text and not as patterns.
proc inside {owner parent} {
  if {$parent eq ""} {
    return [expr {$owner ne ""}]
  }
  return [string equal -length [string length "$parent/"] "$parent/" $owner]
}

proc report_units {kept top} {
  # Timing counts the SRAM macros as registers, and they are counted apart.
  set registers {}
  foreach cell [all_registers -cells] {
    dict set registers [get_full_name $cell] 1
  }
  set counts {}
  dict set counts "" {0 0 0 0}
  foreach instance [dict keys $kept] {
    dict set counts $instance {0 0 0 0}
  }
  foreach cell [get_cells -hierarchical *] {
    set name [get_full_name $cell]
    set split [string last "/" $name]
    set owner [expr {$split < 0 ? "" : [string range $name 0 [expr {$split - 1}]]}]
    if {![dict exists $counts $owner]} {
      error "cell $name lies in no kept instance"
    }
    lassign [dict get $counts $owner] cells regs macros bits
    incr cells
    if {[get_property $cell is_macro]} {
      incr macros
      incr bits [macro_bits [get_property $cell ref_name]]
    } elseif {[dict exists $registers $name]} {
      incr regs
    }
    dict set counts $owner [list $cells $regs $macros $bits]
  }

  set format "%-40s %-16s %9s %9s %6s %10s"
  puts [format $format instance module cells registers macros macro_bits]
  set total {0 0 0 0}
  foreach owner [lsort [dict keys $counts]] {
    set row [dict get $counts $owner]
    set inner 0
    foreach other [dict keys $counts] {
      if {[inside $other $owner]} {
        incr inner
      }
    }
    if {[lindex $row 0] == 0 && $inner == 0} {
      error "no cells in $owner"
    }
    if {$owner eq ""} {
      puts [format $format "(top level)" $top {*}$row]
    } else {
      puts [format $format $owner [dict get $kept $owner] {*}$row]
    }
    set total [lmap sum $total value $row {expr {$sum + $value}}]
  }

  # Kept instances that hold others also get the sum of their subtree.
  foreach parent [lsort [dict keys $kept]] {
    set subtree {0 0 0 0}
    set children 0
    dict for {owner row} $counts {
      if {$owner eq $parent || [inside $owner $parent]} {
        set subtree [lmap sum $subtree value $row {expr {$sum + $value}}]
        if {$owner ne $parent} {
          incr children
        }
      }
    }
    if {$children > 0} {
      puts [format $format "$parent/..." subtree {*}$subtree]
    }
  }
  puts [format $format total "" {*}$total]
}

if {$units ne "-"} {
  puts "=== CELLS BY UNIT"
  report_units $kept $top
} else {
  puts "=== IDEAL CLOCK ENDPOINTS"
  report_checks -path_count 5000 -slack_max 0 -format end
  puts "=== IDEAL CLOCK WORST ENDPOINTS"
  report_checks -path_count 20 -format end
  puts "=== IDEAL CLOCK WORST ENDPOINT BY UNIT"
  foreach instance $report_instances {
    if {[llength [get_cells -quiet "$instance.*"]] == 0} {
      error "no cells in $instance"
    }
    puts "Unit $instance"
    report_checks -path_count 1 -format end -to "$instance.*"
  }
  puts "=== IDEAL CLOCK WORST PATH"
  report_checks -path_count 3 -format full
  puts "=== ESTIMATE"
  report_estimate -path_count 4
}
write_netlist $netlist
