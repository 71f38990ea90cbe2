# usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUT_DIR [NAME=VALUE ..]
set top [lindex $argv 0]
set filelist [lindex $argv 1]
set sdc [lindex $argv 2]
set out [lindex $argv 3]
set defines [lrange $argv 4 end]
set kit $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set macros {RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist}
file mkdir $out

# slow corner, macro libraries last because the first sets the units
read_liberty -dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} \
  $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $macros {
  read_liberty $kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}
read_lef -tech $kit/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef $kit/sg13g2_sram/lef/$macro.lef
}

# file list
set sources {}
set options {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  set line [string trim [regsub {//.*|#.*} $line ""]]
  if {$line eq ""} continue
  if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
    foreach dir [split [string trimright $dirs +] +] { lappend options -include $dir }
  } elseif {[regexp {^\+define\+(.*)$} $line -> defines]} {
    foreach define [split [string trimright $defines +] +] { lappend options -define $define }
  } else {
    lappend sources $line
  }
}
close $handle
foreach define $defines { lappend options -define $define }

set_design_rules -same_polarity
read_rtl -top $top {*}$options $sources
link_design $top
read_sdc $sdc
synthesize -stages $out/stages -goal speed

# results
report_cell_usage
report_design_area
report_checks -path_count 5
puts "timing: wns [worst_slack -max] tns [total_negative_slack -max]"
write_netlist $out/$top.v
