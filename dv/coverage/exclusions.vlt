// Coverage scope and exclusions

`verilator_config

// Count the design only
coverage_off -file "*dv/*"
coverage_off -file "*/gen/*"
