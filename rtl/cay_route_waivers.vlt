`verilator_config

// Padding bits of the last macro column are written as zero and never read
lint_off -rule UNUSEDSIGNAL -file "*/cay_sram_array.sv" -match "*rdata_padded*"

// A delay line of depth zero is a wire and has no use for its clock and reset
lint_off -rule UNUSEDSIGNAL -file "*/cay_delay_line.sv" -match "*clk_i*"
lint_off -rule UNUSEDSIGNAL -file "*/cay_delay_line.sv" -match "*rst_ni*"

// rst_ni is the asynchronous reset of the flops and also the disable condition
// of every concurrent assertion, which Verilator reads as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The package names every width, format and latency of the block, and some
// serve only the testbench, the register header or the specification
lint_off -rule UNUSEDPARAM -file "*/cay_route_pkg.sv"
