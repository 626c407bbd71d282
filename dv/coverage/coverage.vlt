`verilator_config

// Count the design only
coverage_off -file "*dv/*"
