# Synthesis of one unit for layout
# Words: output folder, SDC, file list, top, define, parameters (NAME=VALUE,.. or -), threads,
# platform folder, then Liberty files (macros last)

lassign $argv out_dir sdc_file file_list top_name define params threads platform_dir
set lib_files [lrange $argv 8 end]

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

# Fail on a missing report line
proc need {text pattern what} {
  if {![regexp -line $pattern $text -> value]} {
    puts "pnr synth: FAIL, report line missing: $what"
    exit 1
  }
  return $value
}

file mkdir $out_dir
set files [read_list $file_list]
set rtl_args [list -top $top_name -define $define]
if {$params ne "-"} {
  foreach param [split $params ,] {
    lappend rtl_args -parameter $param
  }
}

# Read the cells, barring those that layout bars, and keep stored values as written
set_thread_count $threads
read_liberty $lib_files
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_tie_cells -per_port -z_outputs -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
read_lef $platform_dir/lef/asap7_tech_1x_201209.lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
flow_source $platform_dir/setRC.tcl
read_rtl {*}$rtl_args {*}$files

# Write the reference for the equivalence check
write_reference -findings $out_dir/ref.found $out_dir/ref.v

# Tell the constraints that this run is before placement, so they leave the reset pins untimed
set rcz_pre_placement 1
read_sdc $sdc_file

# Build for the layout tool's repair, aiming at 95% of the period to leave room for placement
set_layout_estimate -figures {hand_over 0 pin_trees 4 aim 0.95}
set_max_fanout 24 [current_design]
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top_name.v

# Write the reports
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage -flat > $out_dir/cells.txt
report_checks -path_count 20 > $out_dir/paths.txt

# Print the summary
set chan [open $out_dir/results.txt]
set results [read $chan]
close $chan
set cells [need $results {^cells\s+(\d+)$} cells]
set area [need $results {^area\s+([0-9.]+)$} area]
set wns [need $results {^worst slack\s+(\S+)$} "worst slack"]
set macros [llength [get_cells -filter "is_macro==true" *]]
set chan [open $out_dir/summary.txt w]
foreach line [list "cells $cells" "area $area um2" "macros $macros" \
    "worst slack $wns ps (ideal clock)"] {
  puts $line
  puts $chan $line
}
close $chan
