# usage: the flow's run target with RUN_SCRIPT set to this file, after 6_report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

proc worst_slack_of {corner delay} {
  set file $::env(OBJECTS_DIR)/check_${corner}_${delay}.rpt
  report_checks -path_delay $delay -corner $corner -format slack_only > $file
  set worst ""
  set handle [open $file]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^\S+\s+(-?[0-9.]+)$} $line -> slack]} {
      if {$worst eq "" || $slack < $worst} { set worst $slack }
    }
  }
  close $handle
  if {$worst eq ""} { error "no slack reported for $delay at corner $corner" }
  return $worst
}

# timing at both corners
foreach corner {slow fast} {
  puts "pnr-check: setup_$corner [worst_slack_of $corner max]"
  puts "pnr-check: hold_$corner [worst_slack_of $corner min]"
}

# cells other than fill, decap and taps
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  if {![regexp {^sg13g2_(fill|decap)_} $master]} { incr cells }
}
puts "pnr-check: placed_cells $cells"

# wiring and design rules
puts "pnr-check: wiring_faults [check_wiring]"
set drc_file $::env(REPORTS_DIR)/6_final_drc.rpt
set returned [drt::check_drc -output_file $drc_file]
set handle [open $drc_file]
set violations [regexp -all -line {^\s*violation type} [read $handle]]
close $handle
if {[string is integer -strict $returned] && $returned > $violations} { set violations $returned }
puts "pnr-check: drc $violations"
