// Trie rank adder

`include "cay_assert.svh"

module cay_trie_rank
  import cay_acl_pkg::*;
#(
    parameter int unsigned BaseWidth = ResultIndexWidth
) (
    input  logic [BaseWidth-1:0] base_i,
    input  logic [ChunkBits-1:0] bits_i,
    output logic [BaseWidth-1:0] sum_o
);

  localparam int unsigned CountWidth = $clog2(ChunkBits) + 1;
  localparam int unsigned Levels = $clog2(ChunkBits);

  logic [Levels:0][ChunkBits-1:0][CountWidth-1:0] partial;
  logic [CountWidth-1:0] count;

  // Add neighbours pairwise so the popcount is a balanced tree
  always_comb begin
    partial = '0;
    for (int unsigned i = 0; i < ChunkBits; i++) begin
      partial[0][i] = CountWidth'(bits_i[i]);
    end
    for (int unsigned level = 1; level <= Levels; level++) begin
      for (int unsigned i = 0; i < (ChunkBits >> level); i++) begin
        partial[level][i] = partial[level-1][2*i] + partial[level-1][2*i+1];
      end
    end
  end

  assign count = partial[Levels][0];
  assign sum_o = base_i + BaseWidth'(count);

  `CAY_ASSERT_INIT(ChunkPowerOfTwo_A, (1 << Levels) == ChunkBits)
  `CAY_ASSERT_INIT(BaseWideEnough_A, BaseWidth >= CountWidth - 1)

endmodule
