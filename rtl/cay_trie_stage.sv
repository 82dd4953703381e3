// Trie SRAM stage

`include "cay_assert.svh"

module cay_trie_stage
  import cay_acl_pkg::*;
#(
    parameter int unsigned Words = StageWords
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic          [ StageIndexWidth-1:0] stage_i,
    input  cay_table_e                           table_i,
    // The slot bus is shared by every table, so some of its fields stay unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  cay_slot_bus_t                        slot_bus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cay_pipe_ctl_t                        ctl_i,
    input  logic          [       AddrWidth-1:0] addr_i,
    input  logic                                 walk_i,
    input  cay_chunk_t                           target_i,
    input  logic          [       ChunkBits-1:0] target_bits_i,
    input  logic                                 hit_i,
    input  logic          [ResultIndexWidth-1:0] match_base_i,
    input  logic          [       ChunkBits-1:0] match_bits_i,
    input  logic                                 fault_i,
    output cay_pipe_ctl_t                        ctl_o,
    output logic          [       AddrWidth-1:0] addr_o,
    output logic                                 walk_o,
    output cay_chunk_t                           target_o,
    output logic          [       ChunkBits-1:0] target_bits_o,
    output logic                                 hit_o,
    output logic          [ResultIndexWidth-1:0] match_base_o,
    output logic          [       ChunkBits-1:0] match_bits_o,
    output logic                                 fault_o,
    output logic                                 rd_valid_o,
    output logic          [   TrieWordWidth-1:0] rd_data_o
);

  localparam int unsigned WordAddrWidth = $clog2(Words);
  localparam int unsigned SlotStageLsb = StageAddrWidth;
  localparam int unsigned RecordSelectWidth = $clog2(LeafRecordsPerWord);

  // Access cycle
  logic [LeafIndexWidth-1:0] child_index;
  logic [ResultIndexWidth-1:0] match_ptr;
  logic key_read;
  logic slot_here;
  logic sram_ce;
  logic sram_we;
  logic [WordAddrWidth-1:0] sram_addr;
  logic [TrieWordWidth-1:0] sram_rdata;

  // Data cycle registers
  cay_pipe_ctl_t ctl_q;
  logic [AddrWidth-1:0] addr_q;
  logic walk_q;
  logic read_q;
  logic slot_read_q;
  cay_chunk_t target_q;
  logic hit_q;
  logic [ResultIndexWidth-1:0] match_ptr_q;
  logic fault_q;

  // Data cycle decode
  cay_trie_node_t node;
  // The reserved bits of a leaf word are never read
  /* verilator lint_off UNUSEDSIGNAL */
  cay_trie_leaf_word_t leaf_word;
  /* verilator lint_on UNUSEDSIGNAL */
  cay_leaf_record_t record;
  logic node_read;
  logic leaf_read;
  logic node_fault;
  logic leaf_fault;
  logic last_depth;
  logic skip_match;
  logic internal_hit;
  logic [ResultIndexWidth-1:0] internal_base;
  logic [ChunkBits-1:0] internal_bits;
  logic external_hit;
  cay_chunk_t external_chunk;
  logic [ChunkBits-1:0] external_bits;
  logic [LeafBitsWidth-1:0] leaf_care;
  logic leaf_match;
  logic child_ahead;

  // Output registers
  cay_pipe_ctl_t ctl_d;
  logic walk_d;
  cay_chunk_t target_d;
  logic [ChunkBits-1:0] target_bits_d;
  logic hit_d;
  logic [ResultIndexWidth-1:0] match_base_d;
  logic [ChunkBits-1:0] match_bits_d;
  logic fault_d;
  cay_pipe_ctl_t ctl_out_q;
  logic [AddrWidth-1:0] addr_out_q;
  logic walk_out_q;
  cay_chunk_t target_out_q;
  logic [ChunkBits-1:0] target_bits_out_q;
  logic hit_out_q;
  logic [ResultIndexWidth-1:0] match_base_out_q;
  logic [ChunkBits-1:0] match_bits_out_q;
  logic fault_out_q;

  // Finish the previous node's child address and result pointer. The data cycle
  // registers only the masked 64-bit chunks, so the popcount and the base add
  // sit here, in front of the SRAM address pins.
  cay_trie_rank #(
      .BaseWidth(LeafIndexWidth)
  ) u_child_rank (
      .base_i(target_i.base),
      .bits_i(target_bits_i),
      .sum_o (child_index)
  );

  cay_trie_rank #(
      .BaseWidth(ResultIndexWidth)
  ) u_match_rank (
      .base_i(match_base_i),
      .bits_i(match_bits_i),
      .sum_o (match_ptr)
  );

  // Enable the SRAM for a walk that targets this stage or for a slot
  assign key_read = ctl_i.valid && walk_i && (target_i.stage == stage_i);
  assign slot_here = ctl_i.slot && (slot_bus_i.op != SlotIdle)
                   && (slot_bus_i.table_id == table_i)
                   && (slot_bus_i.index[SlotStageLsb+:StageIndexWidth] == stage_i);
  assign sram_ce = key_read || slot_here;
  assign sram_we = slot_here && (slot_bus_i.op == SlotWrite);

  always_comb begin
    if (slot_here) begin
      sram_addr = slot_bus_i.index[WordAddrWidth-1:0];
    end else if (target_i.kind == ChildLeaf) begin
      sram_addr = child_index[RecordSelectWidth+:WordAddrWidth];
    end else begin
      sram_addr = child_index[WordAddrWidth-1:0];
    end
  end

  cay_sram_sp #(
      .Words(Words),
      .Width(TrieWordWidth)
  ) u_sram (
      .clk_i  (clk_i),
      .ce_i   (sram_ce),
      .we_i   (sram_we),
      .addr_i (sram_addr),
      .wdata_i(slot_bus_i.data[TrieWordWidth-1:0]),
      .rdata_o(sram_rdata)
  );

  // Register the access cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q       <= '0;
      walk_q      <= 1'b0;
      read_q      <= 1'b0;
      slot_read_q <= 1'b0;
      hit_q       <= 1'b0;
      fault_q     <= 1'b0;
    end else begin
      ctl_q       <= ctl_i;
      walk_q      <= ctl_i.valid && walk_i;
      read_q      <= key_read;
      slot_read_q <= slot_here && (slot_bus_i.op == SlotRead);
      hit_q       <= ctl_i.valid && hit_i;
      fault_q     <= ctl_i.valid && fault_i;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_q         <= addr_i;
    target_q.stage <= target_i.stage;
    target_q.kind  <= target_i.kind;
    target_q.base  <= child_index;
    match_ptr_q    <= match_ptr;
  end

  // Decode the word as a node and as a leaf
  assign node = cay_trie_node_t'(sram_rdata);
  assign leaf_word = cay_trie_leaf_word_t'(sram_rdata);
  assign record = leaf_word.record[target_q.base[RecordSelectWidth-1:0]];
  assign node_read = read_q && (target_q.kind == ChildNode);
  assign leaf_read = read_q && (target_q.kind == ChildLeaf);

  cay_trie_decode u_decode (
      .node_i          (node),
      .addr_i          (addr_q),
      .last_depth_o    (last_depth),
      .skip_match_o    (skip_match),
      .internal_hit_o  (internal_hit),
      .internal_base_o (internal_base),
      .internal_bits_o (internal_bits),
      .external_hit_o  (external_hit),
      .external_chunk_o(external_chunk),
      .external_bits_o (external_bits)
  );

  // A word of the wrong kind counts as an entry missing from the epoch
  assign node_fault  = (node.word_kind != WordNode) || !node.valid[ctl_q.epoch];
  assign leaf_fault  = (leaf_word.word_kind != WordLeaf) || !record.valid[ctl_q.epoch];

  // End the walk at a child that is not in a later stage. The last stage needs
  // no case of its own, because its number is the largest a stage field holds.
  assign child_ahead = external_chunk.stage > stage_i;

  // Compare address bits 8 up to the record length
  always_comb begin
    for (int unsigned i = 0; i < LeafBitsWidth; i++) begin
      leaf_care[i] = (i + int'(record.length)) >= AddrWidth;
    end
  end

  assign leaf_match = ~|((addr_q[LeafBitsWidth-1:0] ^ record.bits) & leaf_care);

  // Walk on, end, or pass the key through
  always_comb begin
    ctl_d         = ctl_q;
    walk_d        = walk_q;
    target_d      = target_q;
    target_bits_d = '0;
    hit_d         = hit_q;
    match_base_d  = match_ptr_q;
    match_bits_d  = '0;
    fault_d       = fault_q;

    if (node_read) begin
      walk_d = 1'b0;
      if (node_fault) begin
        fault_d = 1'b1;
      end else if (skip_match) begin
        if (internal_hit) begin
          hit_d        = 1'b1;
          match_base_d = internal_base;
          match_bits_d = internal_bits;
        end
        if (external_hit && !last_depth && child_ahead) begin
          walk_d        = 1'b1;
          target_d      = external_chunk;
          target_bits_d = external_bits;
        end
      end
    end

    if (leaf_read) begin
      walk_d = 1'b0;
      if (leaf_fault) begin
        fault_d = 1'b1;
      end else if (leaf_match) begin
        hit_d        = 1'b1;
        match_base_d = record.result;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_out_q   <= '0;
      walk_out_q  <= 1'b0;
      hit_out_q   <= 1'b0;
      fault_out_q <= 1'b0;
    end else begin
      ctl_out_q   <= ctl_d;
      walk_out_q  <= walk_d;
      hit_out_q   <= hit_d;
      fault_out_q <= fault_d;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_out_q        <= addr_q;
    target_out_q      <= target_d;
    target_bits_out_q <= target_bits_d;
    match_base_out_q  <= match_base_d;
    match_bits_out_q  <= match_bits_d;
  end

  assign ctl_o         = ctl_out_q;
  assign addr_o        = addr_out_q;
  assign walk_o        = walk_out_q;
  assign target_o      = target_out_q;
  assign target_bits_o = target_bits_out_q;
  assign hit_o         = hit_out_q;
  assign match_base_o  = match_base_out_q;
  assign match_bits_o  = match_bits_out_q;
  assign fault_o       = fault_out_q;

  // Return slot reads the cycle after the access
  assign rd_valid_o    = slot_read_q;
  assign rd_data_o     = slot_read_q ? sram_rdata : '0;

  `CAY_ASSERT_INIT(LastStageIsTop_A, StageCount == (1 << StageIndexWidth))
  `CAY_ASSERT_INIT(WordsFit_A, (Words >= 2) && (Words <= StageWords))

  `CAY_ASSERT(StageInRange_A, (stage_i >= StageIndexWidth'(1)) && (32'(stage_i) < StageCount))
  `CAY_ASSERT(StageConstant_A, $stable(stage_i) && $stable(table_i))

  `CAY_ASSERT(KeyOrSlot_A, !(ctl_i.valid && ctl_i.slot))
  `CAY_ASSERT(CeOnlyWalkOrSlot_A, sram_ce |-> key_read || slot_here)
  `CAY_ASSERT(WriteOnlySlot_A, sram_we |-> slot_here)
  `CAY_ASSERT(TargetNotPassed_A, ctl_i.valid && walk_i |-> target_i.stage >= stage_i)
  `CAY_ASSERT(TargetIncreases_A,
              walk_d && node_read |-> child_ahead && (target_d.stage == external_chunk.stage))
  `CAY_ASSERT(WalkOnlyForKeys_A, walk_d |-> ctl_d.valid)
  `CAY_ASSERT(SlotWordInRange_A, slot_here |-> 32'(slot_bus_i.index[StageAddrWidth-1:0]) < Words)
  `CAY_ASSERT(NodeIndexInRange_A,
              key_read && (target_i.kind == ChildNode) |-> child_index < LeafIndexWidth'(Words))
  `CAY_ASSERT(
      LeafIndexInRange_A,
      key_read && (target_i.kind == ChildLeaf) |-> (child_index >> RecordSelectWidth) < LeafIndexWidth'(Words))
  `CAY_ASSERT_KNOWN(CeKnown_A, sram_ce)

endmodule
