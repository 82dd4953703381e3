`verilator_config

// Count lines in the RTL only, as for the classifier's testbench
coverage_off -file "*dv/tb/*"
