// Latch-based clock gate

`include "cay_assert.svh"

module cay_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  logic enable_q;

  // Latch the enable while the clock is low so clk_o never glitches
  always_latch begin
    if (!clk_i) begin
      enable_q = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & enable_q;

  `CAY_ASSERT_KNOWN(EnableKnown, {en_i, test_en_i}, clk_i, 1'b1)

endmodule
