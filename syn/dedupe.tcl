# Merge identical module copies before synthesis

# Keep one copy of each repeated unit, so that its logic is optimized and mapped
# once rather than once per core or slice.
set dedupe_input $::env(OBJECTS_DIR)/dedupe_input.il
set dedupe_script $::env(OBJECTS_DIR)/dedupe.ys
write_rtlil $dedupe_input
exec -ignorestderr python3 [file dirname $::env(SDC_FILE)]/dedupe_modules.py $dedupe_input > $dedupe_script
script $dedupe_script
hierarchy -top $::env(DESIGN_NAME)
file delete $dedupe_input
