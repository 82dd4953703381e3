`verilator_config

// The table preload writes these flops from the testbench
lint_off -rule MULTIDRIVEN -file "*cay_trie_root.sv" -match "*'key_root_q'*"
lint_off -rule MULTIDRIVEN -file "*cay_tcam_entry.sv" -match "*'value_q'*"
lint_off -rule MULTIDRIVEN -file "*cay_tcam_entry.sv" -match "*'care_q'*"
