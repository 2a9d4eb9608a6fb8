`verilator_config
// only the RTL is measured
coverage_off -file "dv/*"
