# Synthesis with parallel module mapping

# Map the design modules in separate processes, a few at a time, and read them
# back. The flow's abc pass maps one module after another, and the fully
# associative walk caches, L1 arrays and request-network age matrix take most of
# an hour of it at full size. The command is defined before the flow imports the
# Yosys commands, so the import keeps this one.
set syn_dir [file dirname [file normalize [info script]]]
proc abc { args } {
  set work $::env(OBJECTS_DIR)/abc_modules
  file delete -force $work
  file mkdir $work
  yosys write_rtlil $work/design.il
  set args_file [open $work/abc_args.txt w]
  puts $args_file [join $args " "]
  close $args_file
  set jobs [expr {[info exists ::env(DZ_SYNTH_JOBS)] ? $::env(DZ_SYNTH_JOBS) : 3}]
  exec python3 $::syn_dir/map_modules.py $work/design.il $work/abc_args.txt \
    --jobs $jobs --yosys $::env(YOSYS_EXE) >@ stdout 2>@ stderr
  set mapped [open $work/mapped.txt r]
  foreach file [split [string trim [read $mapped]] "\n"] {
    yosys read_rtlil -overwrite $file
  }
  close $mapped
  file delete $work/design.il
}

source $::env(SCRIPTS_DIR)/synth.tcl
