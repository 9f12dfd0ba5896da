# Netlist cells as logic for Verilator

# Replace every standard cell by the function its Liberty file gives and keep the
# design's own modules, so that Verilator reads plain assignments and flip-flops
# instead of a third of a million cell instances.
yosys -import
foreach lib $::env(DZ_GATE_LIBS) {
  read_liberty -ignore_miss_func -ignore_miss_dir $lib
}
foreach ram $::env(DZ_GATE_RAM) {
  read_verilog -lib $ram
}
read_verilog $::env(DZ_GATE_NETLIST)
hierarchy -check -top dz_top

# Stop on a clock gate, the one cell family whose Liberty output has no function
select -assert-none t:ICG*

# Dissolve the cells into their units
setattr -mod -set keep_hierarchy 1 *
setattr -mod -unset keep_hierarchy *_ASAP7_75t_R
flatten

# Drop the cells' internal net names and scope records, which otherwise more than
# double the netlist that Verilator has to read
delete t:\$scopeinfo
opt_clean -purge
select -assert-none t:*_ASAP7_75t_R
stat
write_verilog -noattr $::env(DZ_GATE_OUT)
