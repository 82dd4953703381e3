`verilator_config

// The table preload writes these flops from the testbench
lint_off -rule MULTIDRIVEN -file "*cay_trie_root.sv" -match "*'key_root_q'*"
lint_off -rule MULTIDRIVEN -file "*cay_tcam_entry.sv" -match "*'value_q'*"
lint_off -rule MULTIDRIVEN -file "*cay_tcam_entry.sv" -match "*'care_q'*"

// Count lines in the RTL only. The coverage report reads no testbench line,
// and the counters in the inlined test sequences only lengthen the compile.
coverage_off -file "*dv/tb/*"
