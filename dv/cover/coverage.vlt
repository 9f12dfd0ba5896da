`verilator_config

// Count line and branch coverage of the RTL only
coverage_off -file "dv/bfm/*"
coverage_off -file "dv/checkers/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
