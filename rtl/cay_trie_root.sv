// Trie root stage

`include "cay_assert.svh"

module cay_trie_root
  import cay_acl_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  cay_table_e                           table_i,
    input  logic                                 epoch_i,
    input  logic                                 retire_i,
    // The slot bus is shared by every table, so some of its fields stay unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  cay_slot_bus_t                        slot_bus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cay_pipe_ctl_t                        ctl_i,
    input  logic          [       AddrWidth-1:0] addr_i,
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
    output logic          [    TrieRootBits-1:0] rd_data_o
);

  cay_trie_root_t [1:0] root_q;
  cay_trie_root_t root;
  cay_pipe_ctl_t ctl_q;
  logic [AddrWidth-1:0] addr_q;
  logic slot_here;
  logic slot_write;
  logic slot_read;

  logic last_depth;
  logic skip_match;
  logic internal_hit;
  logic [ResultIndexWidth-1:0] internal_base;
  logic [ChunkBits-1:0] internal_bits;
  logic external_hit;
  cay_chunk_t external_chunk;
  logic [ChunkBits-1:0] external_bits;

  logic walk_d;
  cay_chunk_t target_d;
  logic [ChunkBits-1:0] target_bits_d;
  logic hit_d;
  logic [ResultIndexWidth-1:0] match_base_d;
  logic [ChunkBits-1:0] match_bits_d;
  cay_pipe_ctl_t ctl_out_q;
  logic [AddrWidth-1:0] addr_out_q;
  logic walk_out_q;
  cay_chunk_t target_out_q;
  logic [ChunkBits-1:0] target_bits_out_q;
  logic hit_out_q;
  logic [ResultIndexWidth-1:0] match_base_out_q;
  logic [ChunkBits-1:0] match_bits_out_q;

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
  assign slot_here  = ctl_q.slot && (slot_bus_i.op != SlotIdle) && (slot_bus_i.table_id == table_i);
  assign slot_write = slot_here && (slot_bus_i.op == SlotWrite);
  assign slot_read  = slot_here && (slot_bus_i.op == SlotRead);

  // Hold both roots, write the next copy, copy forward on retire
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= '0;
    end else if (slot_write) begin
      root_q[slot_bus_i.epoch] <= slot_bus_i.data[TrieRootBits-1:0];
    end else if (retire_i) begin
      root_q[!epoch_i] <= root_q[epoch_i];
    end
  end

  assign rd_valid_o = slot_read;
  assign rd_data_o = slot_read ? root_q[slot_bus_i.epoch] : '0;

  // Decode the root of the key's epoch
  assign root = root_q[ctl_q.epoch];

  cay_trie_decode u_decode (
      .node_i          (root.node),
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

  // Start the walk, an empty root gives no match
  always_comb begin
    walk_d        = 1'b0;
    target_d      = external_chunk;
    target_bits_d = external_bits;
    hit_d         = 1'b0;
    match_base_d  = root.zero_result;
    match_bits_d  = '0;

    if (ctl_q.valid && root.valid) begin
      hit_d = root.zero_valid;
      if (skip_match) begin
        if (internal_hit) begin
          hit_d        = 1'b1;
          match_base_d = internal_base;
          match_bits_d = internal_bits;
        end
        walk_d = external_hit && !last_depth && (external_chunk.stage != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_out_q  <= '0;
      walk_out_q <= 1'b0;
      hit_out_q  <= 1'b0;
    end else begin
      ctl_out_q  <= ctl_q;
      walk_out_q <= walk_d;
      hit_out_q  <= hit_d;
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
  assign fault_o       = 1'b0;

  `CAY_ASSERT(KeyOrSlot_A, !(ctl_q.valid && ctl_q.slot))
  `CAY_ASSERT(TableConstant_A, $stable(table_i))
  `CAY_ASSERT(SlotIndexZero_A, slot_here |-> slot_bus_i.index == '0)
  `CAY_ASSERT(RetireNotWithWrite_A, !(retire_i && slot_write))
  `CAY_ASSERT(WalkOnlyForKeys_A, walk_d |-> ctl_q.valid)

endmodule
