# M04 against the unmutated counters

# Read the unit from both trees, gold/ being the unmutated one
[gold]
read_slang -D SYNTHESIS --keep-hierarchy -I gold/rtl gold/rtl/cay_acl_pkg.sv gold/rtl/cay_counters.sv gold/rtl/cay_sram_1r1w.sv gold/rtl/cay_sram_array.sv --top cay_counters

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -I rtl rtl/cay_acl_pkg.sv rtl/cay_counters.sv rtl/cay_sram_1r1w.sv rtl/cay_sram_array.sv --top cay_counters

# Start every flop from its reset value and turn the asynchronous resets into
# logic, so that a changed reset value is compared like any other. The memory
# is cut out, its read data made an input and its write port outputs.
[script]
prep -top cay_counters
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
delete cay_counters/u_memory
expose -input cay_counters/w:rdata
expose cay_counters/w:operation cay_counters/w:mem_we cay_counters/w:mem_waddr cay_counters/w:mem_wdata
flatten
async2sync

[strategy sat]
use sat
depth 10
