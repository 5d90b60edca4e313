`verilator_config
// Measure the design only
coverage_off -file "*dv/*"
