# Checks of one routed unit
# The environment names the results folder of the flow (PNR_RESULTS), the SDC (PNR_SDC), the
# output file (PNR_CHECK) and the Liberty files of the two corners (PNR_SLOW_LIBS, PNR_FAST_LIBS)

set results_dir $::env(PNR_RESULTS)
set sdc_file $::env(PNR_SDC)
set out_file $::env(PNR_CHECK)

# Read the corners and the routed design with its extracted wires
define_corners WC BC
foreach lib $::env(PNR_SLOW_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(PNR_FAST_LIBS) {
  read_liberty -corner BC $lib
}
read_db $results_dir/6_final.odb
read_sdc $sdc_file
set_propagated_clock [all_clocks]
read_spef $results_dir/6_final.spef

set lines {}
set failed 0

# Count cells, macros and area, leaving out fill and tap cells
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[string match TAPCELL* [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
lappend lines [format "cells %d macros %d area %.0f um2" $cells $macros $area]
if {$cells == 0} {
  lappend lines "FAIL no cells in the routed design"
  set failed 1
}

# Find every net with two or more pins that has no wire, and faults in the metal
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set wiring [check_wiring]
lappend lines "nets $nets unrouted $unrouted wiring_faults $wiring"
if {$unrouted != 0 || $wiring != 0} {
  set failed 1
}

# Check the design rules again on the final layout, without the routing keep-outs, which are no metal
foreach obstruction [$block getObstructions] {
  odb::dbObstruction_destroy $obstruction
}
set drc_file [file rootname $out_file].drc.rpt
drt::check_drc -output_file $drc_file
set chan [open $drc_file]
set drc [regexp -all -line {^\s*violation type} [read $chan]]
close $chan
lappend lines "drc $drc"
if {$drc != 0} {
  set failed 1
}

# Take the worst slack of each corner and side, reset recovery and removal included
foreach corner {WC BC} {
  foreach {side delay} {setup max hold min} {
    set report [file rootname $out_file].$corner.$side.rpt
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 1 > $report
    set chan [open $report]
    set text [read $chan]
    close $chan
    set worst ""
    foreach {all slack} [regexp -all -inline -line {\s(-?[0-9.]+) \((?:MET|VIOLATED)\)\s*$} $text] {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      lappend lines "FAIL no timed path at $corner $side"
      set failed 1
      continue
    }
    lappend lines "$side $corner $worst ps"
    if {$worst < 0} {
      set failed 1
      report_checks -path_delay $delay -corner $corner -group_path_count 20 -slack_max 0 \
        > [file rootname $out_file].$corner.$side.paths.rpt
    }
  }
}

# Report the electrical limits alongside
report_check_types -violators -max_slew -max_capacitance -max_fanout \
  > [file rootname $out_file].limits.rpt

lappend lines [expr {$failed ? "FAIL" : "PASS"}]
set chan [open $out_file w]
foreach line $lines {
  puts $line
  puts $chan $line
}
close $chan
