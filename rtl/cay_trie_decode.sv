// Trie node decode

`include "cay_assert.svh"

module cay_trie_decode
  import cay_acl_pkg::*;
(
    // Kind and valid bits are checked by the caller, the root has none
    /* verilator lint_off UNUSEDSIGNAL */
    input  cay_trie_node_t                        node_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [       AddrWidth-1:0] addr_i,
    input  logic           [ StageIndexWidth-1:0] stage_i,
    output logic                                  last_depth_o,
    output logic                                  skip_match_o,
    output logic                                  internal_hit_o,
    output logic           [ResultIndexWidth-1:0] internal_base_o,
    output cay_rank_t                             internal_rank_o,
    output logic                                  external_hit_o,
    output cay_chunk_t                            external_chunk_o,
    output logic                                  external_ahead_o,
    output cay_rank_t                             external_rank_o
);

  localparam int unsigned AddrBytes = AddrWidth / ByteBits;
  localparam int unsigned Depths = 1 << StageIndexWidth;
  localparam int unsigned StrideBits = ByteBits;
  localparam int unsigned ByteSelectWidth = $clog2(ChunkBytes);
  localparam int unsigned BitSelectWidth = $clog2(ByteBits);
  localparam int unsigned LowBitsWidth = ByteBits - 1;
  localparam int unsigned InternalPadded = ResultChunkCount * ChunkBits;
  localparam int unsigned InternalIndexWidth = $clog2(InternalPadded);
  localparam int unsigned ChunkSelectWidth = $clog2(ChunkBits);
  localparam int unsigned RankWidth = $bits(cay_rank_t);

  typedef logic [ChunkBytes-1:0][ByteCountWidth-1:0] byte_counts_t;
  typedef logic [ChunkBytes-1:0][ByteBits-1:0] chunk_bytes_t;

  logic [AddrBytes-1:0][ByteBits-1:0] addr_bytes;
  logic [Depths-1:0] depth_hot;
  logic [StrideBits-1:0][Depths-1:0] key_byte_votes;
  logic [StrideBits-1:0] key_byte;
  logic [SkipBytesMax-1:0][Depths-1:0] skip_equal;
  logic [SkipBytesMax-1:0] skip_mismatch;
  logic [InternalPadded-1:0] internal_padded;
  chunk_bytes_t [ResultChunkCount-1:0] internal_chunks;
  chunk_bytes_t [ChunkCount-1:0] external_chunks;
  byte_counts_t [ResultChunkCount-1:0] internal_counts;
  byte_counts_t [ChunkCount-1:0] external_counts;
  logic [ChunkCount-1:0] chunk_ahead;
  logic [StrideBits:1] group_hit;
  logic [StrideBits:1] group_win;
  logic [StrideBits:1][InternalIndexWidth-1:0] group_index;
  cay_rank_t [StrideBits:1] group_rank;
  logic [RankWidth-1:0][StrideBits:1] winner_rank;
  logic [ResultIndexWidth-1:0][StrideBits:1] winner_base;

  function automatic logic [ByteCountWidth-1:0] byte_popcount(input logic [ByteBits-1:0] value);
    return ByteCountWidth'($countones(value));
  endfunction

  // Keep the popcounts of the bytes below a position and the bits below it
  // in its own byte
  function automatic cay_rank_t rank_below(input byte_counts_t counts, input chunk_bytes_t bytes,
                                           input logic [ChunkSelectWidth-1:0] position);
    cay_rank_t rank;
    logic [ByteSelectWidth-1:0] byte_index;
    logic [BitSelectWidth-1:0] bit_index;
    byte_index = position[ChunkSelectWidth-1:BitSelectWidth];
    bit_index  = position[BitSelectWidth-1:0];
    for (int unsigned j = 0; j < ChunkBytes; j++) begin
      rank.byte_counts[j] = (ByteSelectWidth'(j) < byte_index) ? counts[j] : '0;
    end
    rank.low_bits = bytes[byte_index][LowBitsWidth-1:0]
                  & ((LowBitsWidth'(1) << bit_index) - LowBitsWidth'(1));
    return rank;
  endfunction

  // Number the address bytes from the most significant one
  always_comb begin
    for (int unsigned p = 0; p < AddrBytes; p++) begin
      addr_bytes[p] = addr_i[AddrWidth-1-ByteBits*p-:ByteBits];
    end
  end

  // Decode the depth once. Each byte select then sees one line per depth, not
  // a depth bit that fans out to every byte mux of the node.
  always_comb begin
    for (int unsigned d = 0; d < Depths; d++) begin
      depth_hot[d] = node_i.depth == StageIndexWidth'(d);
    end
  end

  assign last_depth_o = depth_hot[StageCount-1];

  // Select the key byte of the node's depth
  always_comb begin
    for (int unsigned b = 0; b < StrideBits; b++) begin
      for (int unsigned d = 0; d < Depths; d++) begin
        key_byte_votes[b][d] = depth_hot[d] && addr_bytes[d][b];
      end
      key_byte[b] = |key_byte_votes[b];
    end
  end

  // Compare each skipped byte at every depth at once and select the result by
  // depth afterwards, so that the compares start as soon as the word is read.
  // Skipped bytes above the first address byte are compared with zero.
  always_comb begin
    for (int unsigned i = 0; i < SkipBytesMax; i++) begin
      for (int unsigned d = 0; d < Depths; d++) begin
        if (d > i) begin
          skip_equal[i][d] = depth_hot[d] && (addr_bytes[d-1-i] == node_i.skip_bytes[ByteBits*i+:ByteBits]);
        end else begin
          skip_equal[i][d] = depth_hot[d] && (node_i.skip_bytes[ByteBits*i+:ByteBits] == '0);
        end
      end
      skip_mismatch[i] = (i < int'(node_i.skip)) && !(|skip_equal[i]);
    end
  end

  assign skip_match_o = ~|skip_mismatch;

  // Count the set bits of every byte of both bitmaps while the key byte is
  // still being selected
  assign internal_padded = InternalPadded'(node_i.internal);
  assign internal_chunks = internal_padded;
  assign external_chunks = node_i.external;

  always_comb begin
    for (int unsigned c = 0; c < ResultChunkCount; c++) begin
      for (int unsigned j = 0; j < ChunkBytes; j++) begin
        internal_counts[c][j] = byte_popcount(internal_chunks[c][j]);
      end
    end
    for (int unsigned c = 0; c < ChunkCount; c++) begin
      for (int unsigned j = 0; j < ChunkBytes; j++) begin
        external_counts[c][j] = byte_popcount(external_chunks[c][j]);
      end
    end
  end

  // Find every prefix length of this stride that the byte extends
  always_comb begin
    for (int unsigned j = 1; j <= StrideBits; j++) begin
      logic [InternalIndexWidth-ChunkSelectWidth-1:0] chunk;
      group_index[j] = InternalIndexWidth'((1 << j) - 2)
                     + InternalIndexWidth'(key_byte >> (StrideBits - j));
      group_hit[j] = internal_padded[group_index[j]];
      chunk = group_index[j][InternalIndexWidth-1:ChunkSelectWidth];
      group_rank[j] = rank_below(internal_counts[chunk], internal_chunks[chunk],
                                 group_index[j][ChunkSelectWidth-1:0]);
    end
  end

  // Keep the longest length only
  always_comb begin
    for (int unsigned j = 1; j <= StrideBits; j++) begin
      group_win[j] = group_hit[j] && !(|(group_hit >> j));
    end
  end

  // Select the winner's rank and result base
  always_comb begin
    for (int unsigned j = 1; j <= StrideBits; j++) begin
      for (int unsigned k = 0; k < RankWidth; k++) begin
        winner_rank[k][j] = group_win[j] && group_rank[j][k];
      end
      for (int unsigned k = 0; k < ResultIndexWidth; k++) begin
        winner_base[k][j] = group_win[j]
                          && node_i.result_base[group_index[j][InternalIndexWidth-1:ChunkSelectWidth]][k];
      end
    end
    for (int unsigned k = 0; k < RankWidth; k++) begin
      internal_rank_o[k] = |winner_rank[k];
    end
    for (int unsigned k = 0; k < ResultIndexWidth; k++) begin
      internal_base_o[k] = |winner_base[k];
    end
  end

  assign internal_hit_o = |group_hit;

  // Compare every chunk's stage with this one before the key byte is known
  always_comb begin
    for (int unsigned c = 0; c < ChunkCount; c++) begin
      chunk_ahead[c] = node_i.chunk[c].stage > stage_i;
    end
  end

  // Look up the child of this byte
  assign external_hit_o = node_i.external[key_byte];
  assign external_chunk_o = node_i.chunk[key_byte[StrideBits-1:ChunkSelectWidth]];
  assign external_ahead_o = chunk_ahead[key_byte[StrideBits-1:ChunkSelectWidth]];
  assign external_rank_o = rank_below(
      external_counts[key_byte[StrideBits-1:ChunkSelectWidth]],
      external_chunks[key_byte[StrideBits-1:ChunkSelectWidth]],
      key_byte[ChunkSelectWidth-1:0]
  );

  `CAY_ASSERT_INIT(StrideFitsChunks_A, InternalPadded >= InternalBits)
  `CAY_ASSERT_INIT(ExternalIsByte_A, ExternalBits == 256)
  `CAY_ASSERT_INIT(DepthsAreStages_A, Depths == StageCount)
  `CAY_ASSERT_INIT(ByteCountFits_A, (1 << ByteCountWidth) > ByteBits)

endmodule
