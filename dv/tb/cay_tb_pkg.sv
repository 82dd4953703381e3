// Testbench host and reference model

package cay_tb_pkg;

  `include "cay_tb_rules.svh"
  `include "cay_tb_axi.svh"
  `include "cay_tb_encoder.svh"
  `include "cay_tb_trie.svh"
  `include "cay_tb_image.svh"
  `include "cay_tb_host.svh"

endpackage
