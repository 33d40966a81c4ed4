`verilator_config

// only the design is measured, cover points of dv/coverage still count
coverage_off -file "dv/*"
