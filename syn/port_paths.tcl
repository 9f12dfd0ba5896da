# Paths from input to output ports

# Name the cells on one path: wire, buffers or logic
# Inverters count as buffers, because they only drive the signal on.
proc port_path_kind { path_end } {
  set kind wire
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [$pin is_top_level_port] } {
      continue
    }
    set cell [[$pin instance] liberty_cell]
    if { $cell == "NULL" || !([$cell is_buffer] || [$cell is_inverter]) } {
      return logic
    }
    set kind buffers
  }
  return $kind
}

# Format one setup slack in ps
proc port_path_slack { path_end } {
  if { [$path_end is_unconstrained] } {
    return unconstrained
  }
  return [format %.1f [get_property $path_end slack]]
}

# Compare two paths by slack, unconstrained last
proc port_path_compare { first second } {
  set keys {}
  foreach path [list $first $second] {
    set slack [lindex $path 0]
    lappend keys [expr {$slack == "unconstrained" ? 1e30 : $slack}]
  }
  lassign $keys a b
  return [expr {$a < $b ? -1 : $a > $b ? 1 : 0}]
}

# Strip the bit index from a port name
proc port_base_name { name } {
  regsub {\[[0-9]+\]$} $name {} base
  return $base
}

# Report every input-to-output port path at one corner
# A path is a pair of input and output port bits joined by a timed path, with the
# slack and kind of its worst setup path. Paths from the reset are counted apart,
# because reset gates every valid and ready output on purpose.
proc report_port_paths { prefix corner scene_args { limit 50 } } {
  set search [list {*}$scene_args -path_delay max -unconstrained \
    -group_path_count 1000000 -endpoint_path_count 1]

  # Split reset from the data and handshake inputs
  set data_names [dict create]
  set data_inputs {}
  foreach port [all_inputs -no_clocks] {
    set name [get_full_name $port]
    if { $name != "rst" } {
      dict set data_names $name 1
      lappend data_inputs $port
    }
  }

  # Find the outputs that any data input reaches
  set outputs {}
  if { [llength $data_inputs] > 0 && [llength [all_outputs]] > 0 } {
    foreach path_end [find_timing_paths {*}$search -from $data_inputs -to [all_outputs]] {
      lappend outputs [get_property $path_end endpoint]
    }
  }

  # Trace each input in the fan-in of those outputs to every output it reaches
  set inputs {}
  if { [llength $outputs] > 0 } {
    foreach pin [get_fanin -to $outputs -flat -startpoints_only -trace_arcs timing] {
      if { [$pin is_top_level_port] && [dict exists $data_names [get_full_name $pin]] } {
        lappend inputs [get_full_name $pin]
      }
    }
  }
  # Keep the worst path of each pair, since an endpoint may end paths of more than one group
  set pairs [dict create]
  set reached [dict create]
  foreach input [lsort -unique $inputs] {
    foreach path_end [find_timing_paths {*}$search -from [get_ports $input] -to $outputs] {
      set output [get_full_name [get_property $path_end endpoint]]
      dict set reached $output 1
      set path [list [port_path_slack $path_end] $input $output [port_path_kind $path_end]]
      set key [list $input $output]
      if { ![dict exists $pairs $key] || [port_path_compare $path [dict get $pairs $key]] < 0 } {
        dict set pairs $key $path
      }
    }
  }
  set paths [dict values $pairs]

  # Check that the traced paths reach every output found at first
  foreach pin $outputs {
    if { ![dict exists $reached [get_full_name $pin]] } {
      puts "$prefix ports error $corner output [get_full_name $pin] reached by no traced input"
    }
  }

  # Summarize the data and handshake paths
  set paths [lsort -command port_path_compare $paths]
  set constrained [lsearch -all -inline -not -index 0 $paths unconstrained]
  set worst [expr {[llength $constrained] > 0 ? [lindex $constrained 0 0] : "none"}]
  set input_names [lsort -unique [lmap path $paths {lindex $path 1}]]
  set output_names [lsort -unique [lmap path $paths {lindex $path 2}]]
  set bare [llength [lsearch -all -not -index 3 $paths logic]]
  puts "$prefix ports $corner [llength $paths] $worst inputs [llength $input_names]\
    outputs [llength $output_names] without logic $bare"

  # Count the reset paths
  set reset_count 0
  set reset_worst none
  set reset [get_ports -quiet rst]
  if { [llength $reset] > 0 && [llength [all_outputs]] > 0 } {
    set reset_slacks {}
    set reset_outputs [dict create]
    foreach path_end [find_timing_paths {*}$search -from $reset -to [all_outputs]] {
      dict set reset_outputs [get_full_name [get_property $path_end endpoint]] 1
      if { ![$path_end is_unconstrained] } {
        lappend reset_slacks [get_property $path_end slack]
      }
    }
    set reset_count [dict size $reset_outputs]
    if { [llength $reset_slacks] > 0 } {
      set reset_worst [format %.1f [tcl::mathfunc::min {*}$reset_slacks]]
    }
  }
  puts "$prefix ports reset $corner $reset_count $reset_worst"

  # Group the paths by bus pair, worst first
  set buses [dict create]
  foreach path $paths {
    lassign $path slack input output kind
    set key [list [port_base_name $input] [port_base_name $output]]
    if { ![dict exists $buses $key] } {
      dict set buses $key [list $slack 0 $kind]
    }
    lassign [dict get $buses $key] bus_slack count bus_kind
    if { $kind == "logic" || ($kind == "buffers" && $bus_kind == "wire") } {
      set bus_kind $kind
    }
    dict set buses $key [list $bus_slack [expr {$count + 1}] $bus_kind]
  }
  set shown 0
  dict for {key value} $buses {
    if { $shown < $limit } {
      lassign $value slack count kind
      puts "$prefix ports bus $corner $slack [lindex $key 0] [lindex $key 1] $count $kind"
    }
    incr shown
  }
  puts "$prefix ports buses listed $corner [expr {min($shown, $limit)}] of [dict size $buses]"

  # List the paths bit by bit, worst first
  foreach path [lrange $paths 0 [expr {$limit - 1}]] {
    lassign $path slack input output kind
    puts "$prefix ports path $corner $slack $input $output $kind"
  }
  puts "$prefix ports paths listed $corner [expr {min([llength $paths], $limit)}] of [llength $paths]"
  puts "$prefix ports end $corner"
}
