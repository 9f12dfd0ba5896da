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

# List every endpoint below the setup margin, for grouping by unit
set margin [expr {[info exists ::env(DZ_MARGIN)] ? $::env(DZ_MARGIN) : 300}]
puts "endpoints below $margin ps"
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max $margin -format summary
puts "end of endpoints"
