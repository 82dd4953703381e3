// Trie rank adder

`include "cay_assert.svh"

module cay_trie_rank
  import cay_acl_pkg::*;
#(
    parameter int unsigned BaseWidth = ResultIndexWidth
) (
    input  logic      [BaseWidth-1:0] base_i,
    input  cay_rank_t                 rank_i,
    output logic      [BaseWidth-1:0] sum_o
);

  localparam int unsigned PairWidth = ByteCountWidth + 1;
  localparam int unsigned QuadWidth = ByteCountWidth + 2;
  localparam int unsigned CountWidth = $clog2(ChunkBits);
  localparam int unsigned LowCountWidth = $clog2(ByteBits);

  logic [ChunkBytes/2-1:0][PairWidth-1:0] pair_counts;
  logic [ChunkBytes/4-1:0][QuadWidth-1:0] quad_counts;
  logic [CountWidth-1:0] byte_total;
  logic [LowCountWidth-1:0] low_count;
  logic [CountWidth-1:0] count;

  // Add the byte popcounts as a balanced tree
  always_comb begin
    for (int unsigned i = 0; i < ChunkBytes / 2; i++) begin
      pair_counts[i] = PairWidth'(rank_i.byte_counts[2*i]) + PairWidth'(rank_i.byte_counts[2*i+1]);
    end
    for (int unsigned i = 0; i < ChunkBytes / 4; i++) begin
      quad_counts[i] = QuadWidth'(pair_counts[2*i]) + QuadWidth'(pair_counts[2*i+1]);
    end
  end

  assign byte_total = CountWidth'(quad_counts[0]) + CountWidth'(quad_counts[1]);

  // Count the bits below the ranked one in its own byte
  always_comb begin
    low_count = '0;
    for (int unsigned i = 0; i < ByteBits - 1; i++) begin
      low_count += LowCountWidth'(rank_i.low_bits[i]);
    end
  end

  // The ranked bit's own byte is never counted whole, so the count fits six bits
  assign count = byte_total + CountWidth'(low_count);
  assign sum_o = base_i + BaseWidth'(count);

  `CAY_ASSERT_INIT(EightBytes_A, ChunkBytes == 8)
  `CAY_ASSERT_INIT(BaseWideEnough_A, BaseWidth >= CountWidth)

endmodule
