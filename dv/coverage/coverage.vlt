`verilator_config
// Measure the RTL only
coverage_off -file "*dv/*"
