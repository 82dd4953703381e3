// Trie SRAM stage

`include "cay_assert.svh"

module cay_trie_stage
  import cay_acl_pkg::*;
#(
    parameter int unsigned Words = StageWords
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic          [StageIndexWidth-1:0] stage_i,
    input  cay_table_e                          table_i,
    input  cay_slot_ctl_t                       slot_i,
    input  logic          [  TrieWordWidth-1:0] slot_data_i,
    input  cay_walk_t                           state_i,
    output cay_walk_t                           state_o,
    output logic                                rd_valid_o,
    output logic          [  TrieWordWidth-1:0] rd_data_o
);

  localparam int unsigned WordAddrWidth = $clog2(Words);
  localparam int unsigned SlotStageLsb = StageAddrWidth;
  localparam int unsigned RecordSelectWidth = $clog2(LeafRecordsPerWord);

  // Access cycle
  logic [LeafIndexWidth-1:0] child_index;
  logic [ResultIndexWidth-1:0] match_sum;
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
  cay_rank_t internal_rank;
  logic external_hit;
  cay_chunk_t external_chunk;
  cay_rank_t external_rank;
  logic [LeafBitsWidth-1:0] leaf_care;
  logic leaf_match;
  logic child_ahead;
  logic node_take;
  logic leaf_take;

  // Next walk state
  cay_walk_t state_d;

  // Finish the previous node's child address and result pointer. The data cycle
  // hands over byte popcounts, so only their sum and the base add sit here, in
  // front of the SRAM address pins.
  cay_trie_rank #(
      .BaseWidth(LeafIndexWidth)
  ) u_child_rank (
      .base_i(state_i.data.target.base),
      .rank_i(state_i.data.target_rank),
      .sum_o (child_index)
  );

  cay_trie_rank #(
      .BaseWidth(ResultIndexWidth)
  ) u_match_rank (
      .base_i(state_i.data.match_base),
      .rank_i(state_i.data.match_rank),
      .sum_o (match_sum)
  );

  assign match_ptr = state_i.flags.take ? match_sum : state_i.data.match_kept;

  // Enable the SRAM for a walk that targets this stage or for a slot
  assign key_read = state_i.flags.ctl.valid && state_i.flags.walk
                  && (state_i.data.target.stage == stage_i);
  assign slot_here = slot_decode(
      state_i.flags.ctl.slot,
      slot_i,
      (slot_i.table_id == table_i) && (slot_i.index[SlotStageLsb+:StageIndexWidth] == stage_i)
  ).here;
  assign sram_ce = key_read || slot_here;
  assign sram_we = slot_decode(
      state_i.flags.ctl.slot,
      slot_i,
      (slot_i.table_id == table_i) && (slot_i.index[SlotStageLsb+:StageIndexWidth] == stage_i)
  ).write;

  always_comb begin
    if (slot_here) begin
      sram_addr = slot_i.index[WordAddrWidth-1:0];
    end else if (state_i.data.target.kind == ChildLeaf) begin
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
      .wdata_i(slot_data_i),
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
      ctl_q <= state_i.flags.ctl;
      walk_q <= state_i.flags.ctl.valid && state_i.flags.walk;
      read_q <= key_read;
      slot_read_q <= slot_decode(
          state_i.flags.ctl.slot,
          slot_i,
          (slot_i.table_id == table_i) && (slot_i.index[SlotStageLsb+:StageIndexWidth] == stage_i)
      ).read;
      hit_q <= state_i.flags.ctl.valid && state_i.flags.hit;
      fault_q <= state_i.flags.ctl.valid && state_i.flags.fault;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_q         <= state_i.data.addr;
    target_q.stage <= state_i.data.target.stage;
    target_q.kind  <= state_i.data.target.kind;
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
      .stage_i         (stage_i),
      .last_depth_o    (last_depth),
      .skip_match_o    (skip_match),
      .internal_hit_o  (internal_hit),
      .internal_base_o (internal_base),
      .internal_rank_o (internal_rank),
      .external_hit_o  (external_hit),
      .external_chunk_o(external_chunk),
      .external_ahead_o(child_ahead),
      .external_rank_o (external_rank)
  );

  // A word of the wrong kind counts as an entry missing from the epoch
  assign node_fault = (node.word_kind != WordNode) || !node.valid[ctl_q.epoch];
  assign leaf_fault = (leaf_word.word_kind != WordLeaf) || !record.valid[ctl_q.epoch];

  // Compare address bits 8 up to the record length
  always_comb begin
    for (int unsigned i = 0; i < LeafBitsWidth; i++) begin
      leaf_care[i] = (i + int'(record.length)) >= AddrWidth;
    end
  end

  assign leaf_match = ~|((addr_q[LeafBitsWidth-1:0] ^ record.bits) & leaf_care);

  // Take a new match from a valid node whose skipped bytes agree, or from a
  // matching leaf record
  assign node_take  = node_read && !node_fault && skip_match && internal_hit;
  assign leaf_take  = leaf_read && !leaf_fault && leaf_match;

  // Walk on, end, or pass the key through. A node read passes its child on
  // even when the walk ends, and a new match on as a candidate beside the
  // pointer kept so far, so that only the flags wait for the late compares.
  // No stage reads a child without the walk flag or a candidate without take.
  always_comb begin
    state_d.flags.ctl        = ctl_q;
    state_d.flags.walk       = 1'b0;
    state_d.flags.hit        = hit_q || node_take || leaf_take;
    state_d.flags.take       = node_take || leaf_take;
    state_d.flags.fault      = fault_q;
    state_d.data.addr        = addr_q;
    state_d.data.target      = target_q;
    state_d.data.target_rank = '0;
    state_d.data.match_base  = internal_base;
    state_d.data.match_rank  = internal_rank;
    state_d.data.match_kept  = match_ptr_q;

    if (node_read) begin
      state_d.data.target      = external_chunk;
      state_d.data.target_rank = external_rank;
      if (node_fault) begin
        state_d.flags.fault = 1'b1;
      end else begin
        state_d.flags.walk = skip_match && external_hit && !last_depth && child_ahead;
      end
    end else if (leaf_read) begin
      state_d.data.match_base = record.result;
      state_d.data.match_rank = '0;
      if (leaf_fault) begin
        state_d.flags.fault = 1'b1;
      end
    end else begin
      state_d.flags.walk = walk_q;
    end
  end

  cay_trie_walk_reg u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .state_i(state_d),
      .state_o(state_o)
  );

  // Return slot reads the cycle after the access
  assign rd_valid_o = slot_read_q;
  assign rd_data_o  = slot_read_q ? sram_rdata : '0;

  // Mark slot bits that no table here uses
  logic unused_slot_bits;
  assign unused_slot_bits = ^{slot_i.clear,
                              slot_i.epoch,
                              slot_i.index[CmdIndexWidth-1:SlotStageLsb+StageIndexWidth]};

  `CAY_ASSERT_INIT(LastStageIsTop_A, StageCount == (1 << StageIndexWidth))
  `CAY_ASSERT_INIT(WordsFit_A, (Words >= 2) && (Words <= StageWords))
  `CAY_ASSERT_INIT(NodeFillsWord_A, $bits(cay_trie_node_t) == TrieWordWidth)
  `CAY_ASSERT_INIT(LeafWordFillsWord_A, $bits(cay_trie_leaf_word_t) == TrieWordWidth)

  `CAY_ASSERT(StageInRange_A, (stage_i >= StageIndexWidth'(1)) && (32'(stage_i) < StageCount))
  `CAY_ASSERT(StageConstant_A, $stable(stage_i) && $stable(table_i))

  `CAY_ASSERT(KeyOrSlot_A, !(state_i.flags.ctl.valid && state_i.flags.ctl.slot))
  `CAY_ASSERT(CeOnlyWalkOrSlot_A, sram_ce |-> key_read || slot_here)
  `CAY_ASSERT(WriteOnlySlot_A, sram_we |-> slot_here)
  `CAY_ASSERT(
      TargetNotPassed_A,
      state_i.flags.ctl.valid && state_i.flags.walk |-> state_i.data.target.stage >= stage_i)
  `CAY_ASSERT(
      TargetIncreases_A,
      state_d.flags.walk && node_read |-> child_ahead && (state_d.data.target.stage == external_chunk.stage))
  `CAY_ASSERT(TakeOnlyOnRead_A, state_d.flags.take |-> read_q && state_d.flags.hit)
  `CAY_ASSERT(SlotWordInRange_A, slot_here |-> 32'(slot_i.index[StageAddrWidth-1:0]) < Words)
  `CAY_ASSERT(
      NodeIndexInRange_A,
      key_read && (state_i.data.target.kind == ChildNode) |-> child_index < LeafIndexWidth'(Words))
  `CAY_ASSERT(
      LeafIndexInRange_A,
      key_read && (state_i.data.target.kind == ChildLeaf) |-> (child_index >> RecordSelectWidth) < LeafIndexWidth'(Words))
  `CAY_ASSERT_KNOWN(CeKnown_A, sram_ce)

endmodule
