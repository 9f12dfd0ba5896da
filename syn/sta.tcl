# Post-synthesis timing of one netlist at one corner

set lib_dir $::env(DZ_LIB_DIR)
set corner $::env(DZ_CORNER)
set top $::env(DZ_TOP)

# Corner libraries, as the platform lists them
set corner_tag [dict get {WC SS BC FF} $corner]
foreach family {AO_RVT_%s_nldm_211120.lib.gz INVBUF_RVT_%s_nldm_220122.lib.gz
                OA_RVT_%s_nldm_211120.lib.gz SEQ_RVT_%s_nldm_220123.lib
                SIMPLE_RVT_%s_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_[format $family $corner_tag]
}
read_liberty $lib_dir/fakeram_256x128.lib
read_liberty $lib_dir/fakeram7_256x34.lib

read_verilog $::env(DZ_NETLIST)
link_design $top
read_sdc $::env(DZ_SDC)

# Leave reset out, because its net is unbuffered until placement
set_false_path -from [get_ports rst]

puts "timing $top at $corner"
report_checks -path_delay max -group_path_count 3 -fields {fanout} -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1

# Group the endpoints by unit
# A unit is a child of the top, or of a slice, or of a slice's miss path. Output
# ports form a group of their own.
proc unit_of { name } {
  set parts [lrange [split $name /] 0 end-1]
  if { [llength $parts] == 0 } {
    return top
  }
  set depth 1
  if { [string match *u_slice [lindex $parts 0]] } {
    set depth [expr {[lindex $parts 1] == "u_miss" ? 3 : 2}]
  }
  return [join [lrange $parts 0 [expr {$depth - 1}]] /]
}
set unit_pins [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend unit_pins [unit_of [get_full_name $pin]] $pin
}
set macros [get_cells -hierarchical -filter "ref_name =~ fakeram*"]
foreach macro_pin [get_pins -of_objects $macros -filter "direction == input"] {
  if { [get_property $macro_pin name] != "clk" } {
    dict lappend unit_pins [unit_of [get_full_name $macro_pin]] $macro_pin
  }
}
dict for {unit pins} $unit_pins {
  group_path -name $unit -to $pins
}
group_path -name ports -to [all_outputs]

# Report the worst path of each unit
puts "unit setup paths"
report_checks -path_delay max -group_path_count 1 -format summary
puts "unit hold paths"
report_checks -path_delay min -group_path_count 1 -format summary
puts "end of unit paths"

# List every endpoint below the setup margin, for grouping by unit
set margin [expr {[info exists ::env(DZ_MARGIN)] ? $::env(DZ_MARGIN) : 300}]
puts "endpoints below $margin ps"
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max $margin -format summary
puts "end of endpoints"

# Report the paths from input to output ports
# Lift the false path from reset first, so that its paths to the outputs are
# counted too. Their slack is that of an unbuffered reset net.
unset_path_exceptions -from [get_ports rst]
source [file join [file dirname [file normalize [info script]]] port_paths.tcl]
report_port_paths timing $corner {}
