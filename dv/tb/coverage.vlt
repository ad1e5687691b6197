`verilator_config
// Only the design is measured
coverage_off -file "dv/*"
