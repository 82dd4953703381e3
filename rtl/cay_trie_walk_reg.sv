// Trie walk state register

`include "cay_assert.svh"

module cay_trie_walk_reg
  import cay_acl_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  cay_walk_t state_i,
    output cay_walk_t state_o
);

  cay_walk_flags_t flags_q;
  cay_walk_data_t  data_q;

  // Reset the flags only, because they qualify every data field
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      flags_q <= state_i.flags;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= state_i.data;
  end

  assign state_o.flags = flags_q;
  assign state_o.data  = data_q;

  `CAY_ASSERT(
      FlagsOnlyForKeys_A,
      state_o.flags.walk || state_o.flags.hit || state_o.flags.fault |-> state_o.flags.ctl.valid)
  `CAY_ASSERT_KNOWN(FlagsKnown_A, state_o.flags)

endmodule
