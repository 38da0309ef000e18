# Synthesis and timing of the whole design
# Words: output folder, SDC, file list, top, define, threads, then Liberty files (macros last)

lassign $argv out_dir sdc_file file_list top_name define threads
set lib_files [lrange $argv 6 end]

# Read a file list, following -F and -f
proc read_list {path} {
  set files {}
  set dir [file dirname $path]
  set chan [open $path]
  foreach line [split [read $chan] "\n"] {
    set line [string trim [regsub {(//|#).*} $line {}]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[Ff]\s+(\S+)} $line -> sub]} {
      lappend files {*}[read_list [file join $dir $sub]]
    } else {
      lappend files [file join $dir $line]
    }
  }
  close $chan
  return $files
}

# Map each instance name to its module, per parent module
proc read_instances {files} {
  set inst [dict create]
  foreach path $files {
    set chan [open $path]
    set text [read $chan]
    close $chan
    if {![regexp {\mmodule\s+(\w+)} $text -> parent]} {
      continue
    }
    foreach {match child name} [regexp -all -inline {\m(rcz_\w+)\s*(?:#\s*\([^;]*?\))?\s*(u_\w+)\s*\(} $text] {
      dict set inst $parent $name $child
    }
  }
  return $inst
}

# Name the chain of rcz_ modules that holds a pin, innermost last
proc unit_of {inst top pin} {
  set module $top
  set chain {}
  foreach part [split [lindex [split $pin /] 0] .] {
    regsub {\[.*$} $part {} part
    if {[dict exists $inst $module $part]} {
      set module [dict get $inst $module $part]
      lappend chain $module
    }
  }
  if {$chain eq ""} {
    return $top
  }
  return [join $chain /]
}

# Fail on a missing report section
proc need {text pattern what} {
  if {![regexp -line $pattern $text -> value]} {
    puts "synth: FAIL, report section missing: $what"
    exit 1
  }
  return $value
}

file mkdir $out_dir
set files [read_list $file_list]
set inst [read_instances $files]

# Read and build, barring the cells that layout bars and keeping stored values as written
set_thread_count $threads
read_liberty $lib_files
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
read_rtl -top $top_name -define $define {*}$files

# Tell the constraints that this run is before placement, so they leave the reset pins untimed
set rcz_pre_placement 1
read_sdc $sdc_file

# Build the buffer trees into the netlist, so the path report times them, and aim at 95% of the
# period to leave room for what placement loses, since gatesyn keeps no margin of its own
set_layout_estimate -figures {hand_over 0 pin_trees 4 aim 0.95}
set_max_fanout 24 [current_design]
synthesize
write_netlist $out_dir/$top_name.v

# Write the reports
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage -flat > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_checks -path_count 1000000 -slack_max 0 -format end > $out_dir/failing.txt
report_checks -path_count 200 -format end > $out_dir/worst.txt

# Read the figures back
set chan [open $out_dir/results.txt]
set results [read $chan]
close $chan
set cells [need $results {^cells\s+(\d+)$} cells]
set area [need $results {^area\s+([0-9.]+)$} area]
set wns [need $results {^worst slack\s+(\S+)$} "worst slack"]
set tns [need $results {^total negative slack\s+(\S+)$} "total negative slack"]
set macros [llength [get_cells -filter "is_macro==true" *]]

# Group end points by unit; each line must parse
set units [dict create]
set failing 0
foreach report {failing.txt worst.txt} {
  set chan [open $out_dir/$report]
  foreach line [split [read $chan] "\n"] {
    if {$line eq "" || $line eq "no path is found"} {
      continue
    }
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end_pin slack start_pin]} {
      puts "synth: FAIL, unparsed line in $report: $line"
      exit 1
    }
    if {$report eq "failing.txt"} {
      incr failing
    }
    set unit [unit_of $inst $top_name $end_pin]
    if {![dict exists $units $unit]} {
      dict set units $unit [list 0 $slack $end_pin $start_pin]
    }
    if {$report eq "failing.txt"} {
      dict set units $unit [lreplace [dict get $units $unit] 0 0 \
          [expr {[lindex [dict get $units $unit] 0] + 1}]]
    }
  }
  close $chan
}

# Print the summary
set chan [open $out_dir/summary.txt w]
foreach line [list \
    "cells $cells" "area $area um2" "macros $macros" \
    "worst slack $wns ps, total negative slack $tns ps, failing end points $failing (ideal clock)" \
    "worst setup path by unit (failing end points, slack, end, start):"] {
  puts $line
  puts $chan $line
}
foreach {unit entry} $units {
  lassign $entry count slack end_pin start_pin
  set line [format "  %-40s %6d %10s  %s  from %s" $unit $count $slack $end_pin $start_pin]
  puts $line
  puts $chan $line
}
close $chan
