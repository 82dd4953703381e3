// Trie result table

`include "cay_assert.svh"

module cay_trie_result
  import cay_acl_pkg::*;
#(
    parameter int unsigned Results = ResultEntries
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  cay_table_e                           table_i,
    input  cay_slot_ctl_t                        slot_i,
    input  logic          [  TrieResultBits-1:0] slot_data_i,
    input  cay_pipe_ctl_t                        ctl_i,
    input  logic                                 hit_i,
    input  logic                                 take_i,
    input  logic          [ResultIndexWidth-1:0] match_base_i,
    input  cay_rank_t                            match_rank_i,
    input  logic          [ResultIndexWidth-1:0] match_kept_i,
    input  logic                                 fault_i,
    output cay_label_t                           label_o,
    output logic                                 epoch_fault_o,
    output logic                                 rd_valid_o,
    output logic          [  TrieResultBits-1:0] rd_data_o
);

  localparam int unsigned EntryAddrWidth = $clog2(Results);

  logic [ResultIndexWidth-1:0] match_sum;
  logic [ResultIndexWidth-1:0] match_ptr;
  logic key_read;
  logic slot_here;
  logic sram_ce;
  logic sram_we;
  logic [EntryAddrWidth-1:0] sram_addr;
  cay_trie_result_t entry;

  logic valid_q;
  logic epoch_q;
  logic read_q;
  logic slot_read_q;
  logic fault_q;

  cay_label_t label_d;
  logic fault_d;
  cay_label_t label_q;
  logic epoch_fault_q;

  // Finish the pointer of the deepest match
  cay_trie_rank #(
      .BaseWidth(ResultIndexWidth)
  ) u_match_rank (
      .base_i(match_base_i),
      .rank_i(match_rank_i),
      .sum_o (match_sum)
  );

  assign match_ptr = take_i ? match_sum : match_kept_i;

  // Read only for a key with a match, or for a slot
  assign key_read  = ctl_i.valid && hit_i;
  assign slot_here = slot_decode(ctl_i.slot, slot_i, slot_i.table_id == table_i).here;
  assign sram_ce   = key_read || slot_here;
  assign sram_we   = slot_decode(ctl_i.slot, slot_i, slot_i.table_id == table_i).write;
  assign sram_addr = slot_here ? slot_i.index[EntryAddrWidth-1:0] : match_ptr[EntryAddrWidth-1:0];

  cay_sram_sp #(
      .Words(Results),
      .Width(TrieResultBits)
  ) u_sram (
      .clk_i  (clk_i),
      .ce_i   (sram_ce),
      .we_i   (sram_we),
      .addr_i (sram_addr),
      .wdata_i(slot_data_i),
      .rdata_o(entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      epoch_q     <= 1'b0;
      read_q      <= 1'b0;
      slot_read_q <= 1'b0;
      fault_q     <= 1'b0;
    end else begin
      valid_q     <= ctl_i.valid;
      epoch_q     <= ctl_i.epoch;
      read_q      <= key_read;
      slot_read_q <= slot_decode(ctl_i.slot, slot_i, slot_i.table_id == table_i).read;
      fault_q     <= ctl_i.valid && fault_i;
    end
  end

  // Pick the half of the key's epoch
  always_comb begin
    label_d = '0;
    fault_d = valid_q && fault_q;
    if (read_q) begin
      if (entry.valid[epoch_q]) begin
        label_d = entry.half[epoch_q];
      end else begin
        fault_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      label_q       <= '0;
      epoch_fault_q <= 1'b0;
    end else begin
      label_q       <= label_d;
      epoch_fault_q <= fault_d;
    end
  end

  assign label_o       = label_q;
  assign epoch_fault_o = epoch_fault_q;

  assign rd_valid_o    = slot_read_q;
  assign rd_data_o     = slot_read_q ? entry : '0;

  // Mark slot bits that no table here uses
  logic unused_slot_bits;
  assign unused_slot_bits = ^{slot_i.clear, slot_i.epoch};

  `CAY_ASSERT_INIT(ResultsFit_A, (Results >= 2) && (Results <= ResultEntries))

  `CAY_ASSERT(KeyOrSlot_A, !(ctl_i.valid && ctl_i.slot))
  `CAY_ASSERT(TableConstant_A, $stable(table_i))
  `CAY_ASSERT(CeOnlyMatchOrSlot_A, sram_ce |-> key_read || slot_here)
  `CAY_ASSERT(WriteOnlySlot_A, sram_we |-> slot_here)
  `CAY_ASSERT(SlotIndexInRange_A, slot_here |-> 32'(slot_i.index) < Results)
  `CAY_ASSERT(MatchInRange_A, key_read |-> 32'(match_ptr) < Results)
  `CAY_ASSERT(LabelLength_A, label_q.len <= LabelLenWidth'(LabelWidth))
  `CAY_ASSERT_KNOWN(CeKnown_A, sram_ce)

endmodule
