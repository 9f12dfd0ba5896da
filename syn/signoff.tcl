# Routed design sign-off figures

source $::env(SCRIPTS_DIR)/load.tcl
set design_file [expr {[info exists ::env(DZ_SIGNOFF_ODB)] ? $::env(DZ_SIGNOFF_ODB) : "6_final.odb"}]
set sdc_file [expr {[info exists ::env(DZ_SIGNOFF_SDC)] ? $::env(DZ_SIGNOFF_SDC) : "6_final.sdc"}]
load_design $design_file $sdc_file
set_propagated_clock [all_clocks]

# Annotate extracted parasitics, or placement estimates where none exist
set spef $::env(RESULTS_DIR)/[file rootname $design_file].spef
if { [file exists $spef] } {
  read_spef $spef
  puts "signoff parasitics spef"
} else {
  estimate_parasitics -placement
  puts "signoff parasitics placement"
}

# Report the worst paths of each corner
foreach corner $::env(CORNERS) {
  puts "signoff paths $corner"
  report_checks -scenes $corner -path_delay max -group_path_count 2 -digits 1
  report_checks -scenes $corner -path_delay min -group_path_count 2 -digits 1
}

# Print one line per figure for the report checker
foreach corner $::env(CORNERS) {
  puts [format "signoff slack setup %s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts [format "signoff slack hold %s %.1f" $corner [sta::worst_slack -min -corner $corner]]
  puts [format "signoff tns setup %s %.1f" $corner [sta::total_negative_slack -max -corner $corner]]
}

# Count cells, macros and unrouted nets
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![string match "*TAPCELL*" [$master getName]] && ![string match "*FILLER*" [$master getName]] && ![string match "*DECAP*" [$master getName]] } {
    incr cells
  }
}
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] != "SIGNAL" && [$net getSigType] != "CLOCK" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "signoff cells $cells"
puts "signoff macros $macros"
puts "signoff unrouted $unrouted"

# Report the paths from input to output ports of each corner
source [file join [file dirname [file normalize [info script]]] port_paths.tcl]
foreach corner $::env(CORNERS) {
  report_port_paths signoff $corner [list -scenes $corner]
}
puts "signoff end"
