cay_trie_tb_pkg.sv
cay_trie_tb.sv
