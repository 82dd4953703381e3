# M21 against the unmutated trie result table

# Read the unit from both trees, gold/ being the unmutated one
[gold]
read_slang -D SYNTHESIS --keep-hierarchy -I gold/rtl gold/rtl/cay_acl_pkg.sv gold/rtl/cay_trie_result.sv gold/rtl/cay_trie_rank.sv gold/rtl/cay_sram_sp.sv gold/rtl/cay_sram_array.sv --top cay_trie_result

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -I rtl rtl/cay_acl_pkg.sv rtl/cay_trie_result.sv rtl/cay_trie_rank.sv rtl/cay_sram_sp.sv rtl/cay_sram_array.sv --top cay_trie_result

# Start every flop from its reset value and turn the asynchronous resets into
# logic, so that a changed reset value is compared like any other. The SRAM
# is cut out, its read data made an input and its controls outputs.
[script]
prep -top cay_trie_result
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
delete cay_trie_result/u_sram
expose -input cay_trie_result/w:entry
expose cay_trie_result/w:sram_ce cay_trie_result/w:sram_we cay_trie_result/w:sram_addr
flatten
async2sync

# Leave fault_q and valid_q unmatched, so that both fall into the partition of
# fault_d and are compared only where they meet. The rank adder is kept whole.
[match cay_trie_result]
gold-nomatch fault_q
gold-nomatch valid_q
gold-nomatch u_match_rank.*

[strategy sat]
use sat
depth 10
