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
    output logic                                  last_depth_o,
    output logic                                  skip_match_o,
    output logic                                  internal_hit_o,
    output logic           [ResultIndexWidth-1:0] internal_base_o,
    output logic           [       ChunkBits-1:0] internal_bits_o,
    output logic                                  external_hit_o,
    output cay_chunk_t                            external_chunk_o,
    output logic           [       ChunkBits-1:0] external_bits_o
);

  localparam int unsigned AddrBytes = AddrWidth / 8;
  localparam int unsigned StrideBits = 8;
  localparam int unsigned InternalPadded = ResultChunkCount * ChunkBits;
  localparam int unsigned InternalIndexWidth = $clog2(InternalPadded);
  localparam int unsigned ChunkSelectWidth = $clog2(ChunkBits);

  logic [AddrBytes+SkipBytesMax-1:0][7:0] padded_bytes;
  logic [7:0] key_byte;
  logic [SkipBytesMax-1:0] skip_mismatch;
  logic [InternalPadded-1:0] internal_padded;
  logic [StrideBits:1] group_hit;
  logic [StrideBits:1] group_win;
  logic [StrideBits:1][InternalIndexWidth-1:0] group_index;
  logic [StrideBits:1][ChunkBits-1:0] group_bits;
  logic [ChunkCount-1:0][ChunkBits-1:0] external_chunks;
  logic [ResultChunkCount-1:0][ChunkBits-1:0] internal_chunks;

  // Order the address bytes so that entry SkipBytesMax + p holds byte p
  always_comb begin
    padded_bytes = '0;
    for (int unsigned p = 0; p < AddrBytes; p++) begin
      padded_bytes[SkipBytesMax+p] = addr_i[AddrWidth-1-8*p-:8];
    end
  end

  assign key_byte = padded_bytes[SkipBytesMax+int'(node_i.depth)];
  assign last_depth_o = node_i.depth == StageIndexWidth'(StageCount - 1);

  // Compare the skipped bytes below the node depth
  always_comb begin
    for (int unsigned i = 0; i < SkipBytesMax; i++) begin
      skip_mismatch[i] = (i < int'(node_i.skip))
                       && (padded_bytes[SkipBytesMax+int'(node_i.depth)-1-i]
                           != node_i.skip_bytes[8*i+:8]);
    end
  end

  assign skip_match_o = ~|skip_mismatch;

  // Find every prefix length of this stride that the byte extends
  assign internal_padded = InternalPadded'(node_i.internal);
  assign internal_chunks = internal_padded;

  always_comb begin
    for (int unsigned j = 1; j <= StrideBits; j++) begin
      logic [ChunkSelectWidth-1:0] offset;
      group_index[j] = InternalIndexWidth'((1 << j) - 2)
                     + InternalIndexWidth'(key_byte >> (StrideBits - j));
      group_hit[j] = internal_padded[group_index[j]];
      offset = group_index[j][ChunkSelectWidth-1:0];
      group_bits[j] = internal_chunks[group_index[j][InternalIndexWidth-1:ChunkSelectWidth]]
                    & ((ChunkBits'(1) << offset) - ChunkBits'(1));
    end
  end

  // Keep the longest length only
  always_comb begin
    for (int unsigned j = 1; j <= StrideBits; j++) begin
      group_win[j] = group_hit[j];
      for (int unsigned k = j + 1; k <= StrideBits; k++) begin
        group_win[j] &= !group_hit[k];
      end
    end
  end

  // Select the winner's rank bits and result base
  always_comb begin
    internal_bits_o = '0;
    internal_base_o = '0;
    for (int unsigned j = 1; j <= StrideBits; j++) begin
      if (group_win[j]) begin
        internal_bits_o |= group_bits[j];
        internal_base_o |= node_i.result_base[group_index[j][InternalIndexWidth-1:ChunkSelectWidth]];
      end
    end
  end

  assign internal_hit_o = |group_hit;

  // Look up the child of this byte
  assign external_chunks = node_i.external;
  assign external_hit_o = node_i.external[key_byte];
  assign external_chunk_o = node_i.chunk[key_byte[7:ChunkSelectWidth]];
  assign external_bits_o = external_chunks[key_byte[7:ChunkSelectWidth]]
                         & ((ChunkBits'(1) << key_byte[ChunkSelectWidth-1:0]) - ChunkBits'(1));

  `CAY_ASSERT_INIT(StrideFitsChunks_A, InternalPadded >= InternalBits)
  `CAY_ASSERT_INIT(ExternalIsByte_A, ExternalBits == 256)

endmodule
