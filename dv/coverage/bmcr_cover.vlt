`verilator_config

// line and branch coverage is measured on the RTL only
coverage_off -file "dv/*"
