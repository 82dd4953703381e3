// Trie root stage

`include "cay_assert.svh"

module cay_trie_root
  import cay_acl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  cay_table_e                       table_i,
    input  logic                             epoch_i,
    input  logic                             retire_i,
    input  cay_slot_ctl_t                    slot_i,
    input  logic          [TrieRootBits-1:0] slot_data_i,
    input  cay_pipe_ctl_t                    ctl_i,
    input  logic          [   AddrWidth-1:0] addr_i,
    output cay_walk_t                        state_o,
    output logic                             rd_valid_o,
    output logic          [TrieRootBits-1:0] rd_data_o
);

  cay_trie_root_t [EpochCount-1:0] root_d;
  cay_trie_root_t [EpochCount-1:0] root_q;
  cay_trie_root_t key_root_q;
  cay_pipe_ctl_t ctl_q;
  logic [AddrWidth-1:0] addr_q;
  logic slot_here;
  logic slot_write;
  logic slot_read;

  logic last_depth;
  logic skip_match;
  logic internal_hit;
  logic [ResultIndexWidth-1:0] internal_base;
  cay_rank_t internal_rank;
  logic external_hit;
  cay_chunk_t external_chunk;
  logic external_ahead;
  logic root_live;
  logic root_take;
  cay_rank_t external_rank;

  cay_walk_t state_d;

  // Register the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= ctl_i;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_q <= addr_i;
  end

  // Slots act on the roots in the cycle a key would read them
  assign slot_here  = slot_decode(ctl_q.slot, slot_i, slot_i.table_id == table_i).here;
  assign slot_write = slot_decode(ctl_q.slot, slot_i, slot_i.table_id == table_i).write;
  assign slot_read  = slot_decode(ctl_q.slot, slot_i, slot_i.table_id == table_i).read;

  // Hold both roots, write the next copy, copy forward on retire
  always_comb begin
    root_d = root_q;
    if (slot_write) begin
      root_d[slot_i.epoch] = slot_data_i;
    end else if (retire_i) begin
      root_d[!epoch_i] = root_q[epoch_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= '0;
    end else begin
      root_q <= root_d;
    end
  end

  assign rd_valid_o = slot_read;
  assign rd_data_o  = slot_read ? root_q[slot_i.epoch] : '0;

  // Select the root of the key's epoch while the request is registered, from
  // the roots as they will stand in the decode cycle. This keeps the epoch
  // select and its fan-out to every root bit off the decode path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_root_q <= '0;
    end else begin
      key_root_q <= root_d[ctl_i.epoch];
    end
  end

  // Decode the key's root as stage 0, ahead of every SRAM stage
  cay_trie_decode u_decode (
      .node_i          (key_root_q.node),
      .addr_i          (addr_q),
      .stage_i         ('0),
      .last_depth_o    (last_depth),
      .skip_match_o    (skip_match),
      .internal_hit_o  (internal_hit),
      .internal_base_o (internal_base),
      .internal_rank_o (internal_rank),
      .external_hit_o  (external_hit),
      .external_chunk_o(external_chunk),
      .external_ahead_o(external_ahead),
      .external_rank_o (external_rank)
  );

  // Start the walk, an empty root gives no match. The /0 result is the
  // pointer kept unless the root's own bitmap matches.
  assign root_live = ctl_q.valid && key_root_q.valid;
  assign root_take = root_live && skip_match && internal_hit;

  always_comb begin
    state_d.flags.ctl = ctl_q;
    state_d.flags.walk = root_live && skip_match && external_hit && !last_depth && external_ahead;
    state_d.flags.hit = root_take || (root_live && key_root_q.zero_valid);
    state_d.flags.take = root_take;
    state_d.flags.fault = 1'b0;
    state_d.data.addr = addr_q;
    state_d.data.target = external_chunk;
    state_d.data.target_rank = external_rank;
    state_d.data.match_base = internal_base;
    state_d.data.match_rank = internal_rank;
    state_d.data.match_kept = key_root_q.zero_result;
  end

  cay_trie_walk_reg u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .state_i(state_d),
      .state_o(state_o)
  );

  // Mark slot bits that no table here uses
  logic unused_slot_bits;
  assign unused_slot_bits = slot_i.clear;

  `CAY_ASSERT(KeyOrSlot_A, !(ctl_q.valid && ctl_q.slot))
  `CAY_ASSERT(TableConstant_A, $stable(table_i))
  `CAY_ASSERT(SlotIndexZero_A, slot_here |-> slot_i.index == '0)
  `CAY_ASSERT(RetireNotWithWrite_A, !(retire_i && slot_write))
  `CAY_ASSERT(KeyRootSelected_A, key_root_q == root_q[ctl_q.epoch])
  `CAY_ASSERT(WalkOnlyForKeys_A, state_d.flags.walk |-> ctl_q.valid)

endmodule
