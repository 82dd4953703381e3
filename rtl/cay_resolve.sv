// Priority resolve and action

`include "cay_assert.svh"

module cay_resolve
  import cay_acl_pkg::*;
#(
    parameter bit CountersEn = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,
    input logic epoch_i,

    // Hits from the array
    input cay_match_t match_i,

    // Results
    output logic        result_valid_o,
    input  logic        result_ready_i,
    output cay_result_t result_o,

    // Update slots
    input  logic                                slot_load_i,
    input  cay_slot_ctl_t                       slot_ctl_i,
    input  logic          [ResolveSlotBits-1:0] slot_data_i,
    input  logic                                retire_i,
    output logic                                rd_valid_o,
    output logic          [ResolveReadBits-1:0] rd_data_o,

    output logic init_done_o
);

  localparam int unsigned ResultWidth = $bits(cay_result_t);
  localparam int unsigned QueueCountWidth = $clog2(ResultQueueDepth + 1);
  localparam int unsigned MatchToPush = AtOutput + 1 - AtBankEncode;

  // Bank encoder step
  logic          [      BankCount-1:0]                      bank_found;
  logic          [      BankCount-1:0][EntryIndexWidth-1:0] bank_entry;
  cay_pipe_ctl_t                                            bank_ctl_q;
  logic          [       TagWidth-1:0]                      bank_tag_q;
  logic          [      BankCount-1:0]                      bank_found_q;
  logic          [      BankCount-1:0][EntryIndexWidth-1:0] bank_entry_q;

  // Cross encoder step
  logic                                                     cross_found;
  logic          [ BankIndexWidth-1:0]                      cross_bank;
  cay_pipe_ctl_t                                            rule_ctl_q;
  logic          [       TagWidth-1:0]                      rule_tag_q;
  logic                                                     rule_hit_q;
  logic          [ RuleIndexWidth-1:0]                      rule_q;

  // Action step
  cay_slot_ctl_t                                            slot_q;
  logic          [ResolveSlotBits-1:0]                      slot_data_q;
  logic                                                     slot_here;
  logic                                                     action_slot;
  logic                                                     action_write;
  logic                                                     action_read;
  logic                                                     default_write;
  logic                                                     default_read;
  logic                                                     counter_read;
  logic          [ RuleIndexWidth-1:0]                      slot_index;
  logic                                                     key_hit;
  logic                                                     action_ce;
  logic          [ RuleIndexWidth-1:0]                      action_addr;
  logic          [    ActionWidth-1:0]                      action_rdata;
  logic          [     EpochCount-1:0][    ActionWidth-1:0] default_q;
  logic                                                     fetch_valid_q;
  logic                                                     fetch_epoch_q;
  logic          [       TagWidth-1:0]                      fetch_tag_q;
  logic                                                     fetch_hit_q;
  logic          [ RuleIndexWidth-1:0]                      fetch_rule_q;
  logic                                                     action_read_q;
  logic                                                     done_valid_q;
  cay_result_t                                              done_q;
  logic                                                     result_valid_q;
  cay_result_t                                              result_q;

  // Read-back and counters
  logic                                                     counter_valid;
  logic          [   CounterWidth-1:0]                      counter_value;
  logic                                                     rd_valid_q;
  logic          [ResolveReadBits-1:0]                      rd_value_d;
  logic          [ResolveReadBits-1:0]                      rd_value_q;

  // Queue
  logic                                                     queue_full;
  logic                                                     queue_empty;
  logic                                                     queue_pop;
  logic          [QueueCountWidth-1:0]                      queue_count;

  // Find the lowest hit of each bank
  for (genvar b = 0; b < BankCount; b++) begin : gen_bank
    cay_priority_encoder #(
        .Width(BankEntries)
    ) u_bank_encoder (
        .request_i(match_i.hits[b*BankEntries+:BankEntries]),
        .found_o  (bank_found[b]),
        .index_o  (bank_entry[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_ctl_q <= '0;
      rule_ctl_q <= '0;
    end else begin
      bank_ctl_q <= match_i.ctl;
      rule_ctl_q <= bank_ctl_q;
    end
  end

  always_ff @(posedge clk_i) begin
    bank_tag_q   <= match_i.tag;
    bank_found_q <= bank_found;
    bank_entry_q <= bank_entry;
  end

  // Find the lowest bank with a hit
  cay_priority_encoder #(
      .Width(BankCount)
  ) u_cross_encoder (
      .request_i(bank_found_q),
      .found_o  (cross_found),
      .index_o  (cross_bank)
  );

  always_ff @(posedge clk_i) begin
    rule_tag_q <= bank_tag_q;
    rule_hit_q <= cross_found;
    rule_q     <= cross_found ? {cross_bank, bank_entry_q[cross_bank]} : '0;
  end

  // Hold the slot beside the action memory
  cay_slot_reg #(
      .DataBits(ResolveSlotBits)
  ) u_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .load_i   (slot_load_i),
      .ctl_i    (slot_ctl_i),
      .data_i   (slot_data_i),
      .ctl_o    (slot_q),
      .data_o   (slot_data_q)
  );

  // Decode the slot at the action step
  assign slot_here = slot_decode(rule_ctl_q.slot, slot_q, 1'b1).here;
  assign slot_index = slot_q.index[RuleIndexWidth-1:0];
  assign action_slot = slot_decode(rule_ctl_q.slot, slot_q, slot_q.table_id == TableAction).here;
  assign action_write = slot_decode(rule_ctl_q.slot, slot_q, slot_q.table_id == TableAction).write;
  assign action_read = slot_decode(rule_ctl_q.slot, slot_q, slot_q.table_id == TableAction).read;
  assign default_write = slot_decode(
      rule_ctl_q.slot, slot_q, slot_q.table_id == TableDefaultAction
  ).write;
  assign default_read = slot_decode(
      rule_ctl_q.slot, slot_q, slot_q.table_id == TableDefaultAction
  ).read;
  assign counter_read = slot_decode(rule_ctl_q.slot, slot_q, slot_q.table_id == TableCounter).read;

  // Read the action of a hit, or serve the slot
  assign key_hit = rule_ctl_q.valid && rule_hit_q;
  assign action_ce = key_hit || action_slot;
  assign action_addr = action_slot ? slot_index : rule_q;

  cay_sram_sp #(
      .Words(RuleCount),
      .Width(ActionWidth)
  ) u_action (
      .clk_i  (clk_i),
      .ce_i   (action_ce),
      .we_i   (action_write),
      .addr_i (action_addr),
      .wdata_i(slot_data_q[ActionWidth-1:0]),
      .rdata_o(action_rdata)
  );

  // Hold the default action per epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      default_q <= '0;
    end else if (default_write) begin
      default_q[slot_q.epoch] <= slot_data_q[ActionWidth-1:0];
    end else if (retire_i) begin
      default_q[!epoch_i] <= default_q[epoch_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q  <= 1'b0;
      action_read_q  <= 1'b0;
      done_valid_q   <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      fetch_valid_q  <= rule_ctl_q.valid;
      action_read_q  <= action_read;
      done_valid_q   <= fetch_valid_q;
      result_valid_q <= done_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_epoch_q <= rule_ctl_q.epoch;
    fetch_tag_q   <= rule_tag_q;
    fetch_hit_q   <= rule_hit_q;
    fetch_rule_q  <= rule_q;
  end

  // Pick the default one cycle after the slot point, so that a default action
  // write lands between the key ahead of its slot and the key behind it
  always_ff @(posedge clk_i) begin
    done_q.tag    <= fetch_tag_q;
    done_q.hit    <= fetch_hit_q;
    done_q.rule   <= fetch_rule_q;
    done_q.action <= fetch_hit_q ? action_rdata : default_q[fetch_epoch_q];
    done_q.epoch  <= fetch_epoch_q;
    result_q      <= done_q;
  end

  // Queue results for the sink
  assign queue_pop = result_valid_o && result_ready_i;

  cay_fifo #(
      .Depth(ResultQueueDepth),
      .Width(ResultWidth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (result_valid_q),
      .data_i (result_q),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (result_o),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  assign result_valid_o = !queue_empty;

  // Count packets per rule
  if (CountersEn) begin : gen_counters
    cay_counters u_counters (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .increment_i (key_hit),
        .read_i      (counter_read),
        .clear_i     (slot_q.clear),
        .index_i     (counter_read ? slot_index : rule_q),
        .read_valid_o(counter_valid),
        .read_value_o(counter_value),
        .init_done_o (init_done_o)
    );
  end else begin : gen_no_counters
    logic init_done_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        init_done_q <= 1'b0;
      end else begin
        init_done_q <= 1'b1;
      end
    end

    assign init_done_o   = init_done_q;
    assign counter_valid = 1'b0;
    assign counter_value = '0;

    // Sink the clear flag, which only counter reads take
    logic unused_slot_bits;
    assign unused_slot_bits = ^{slot_q.clear};
  end

  // Return read data, zero while idle
  always_comb begin
    rd_value_d = '0;
    if (default_read) begin
      rd_value_d = ResolveReadBits'(default_q[slot_q.epoch]);
    end
    if (action_read_q) begin
      rd_value_d = ResolveReadBits'(action_rdata);
    end
    if (counter_valid) begin
      rd_value_d = ResolveReadBits'(counter_value);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_value_q <= '0;
    end else begin
      rd_valid_q <= default_read || action_read_q || counter_valid;
      rd_value_q <= rd_value_d;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_data_o  = rd_value_q;

  `CAY_ASSERT(ActionEnable_A, action_ce |-> key_hit || action_slot)
  `CAY_ASSERT(ActionSlotNotKey_A, !(key_hit && action_slot))
  `CAY_ASSERT(
      SlotIndexInRange_A,
      slot_here && (slot_q.table_id inside {TableAction, TableCounter}) |-> slot_q.index < CmdIndexWidth'(RuleCount))
  `CAY_ASSERT(DefaultIndexZero_A,
              slot_here && (slot_q.table_id == TableDefaultAction) |-> slot_q.index == '0)
  `CAY_ASSERT(CounterReadOnly_A,
              !(slot_here && (slot_q.table_id == TableCounter) && (slot_q.op != SlotRead)))
  `CAY_ASSERT(CounterPresent_A, CountersEn || !counter_read)
  `CAY_ASSERT(DefaultWriteNotRetire_A, !(default_write && retire_i))
  `CAY_ASSERT(OneReadSource_A, $onehot0({default_read, action_read_q, counter_valid}))
  `CAY_ASSERT(ReadDataQuiet_A, !rd_valid_o |-> rd_data_o == '0)
  `CAY_ASSERT(NoKeyBeforeInit_A, !init_done_o |-> !match_i.ctl.valid && !match_i.ctl.slot)
  `CAY_ASSERT(CtlNotBoth_A, !(match_i.ctl.valid && match_i.ctl.slot))
  `CAY_ASSERT(QueueNeverPushedFull_A, result_valid_q |-> !queue_full)
  `CAY_ASSERT(QueueCountInRange_A, queue_count <= QueueCountWidth'(ResultQueueDepth))
  `CAY_ASSERT(KeyReachesQueue_A, match_i.ctl.valid |-> ##MatchToPush result_valid_q)
  `CAY_ASSERT(OnlyKeysReachQueue_A, !match_i.ctl.valid |-> ##MatchToPush !result_valid_q)
  `CAY_ASSERT(QueueValidKnown_A, !$isunknown(result_valid_o))
  `CAY_ASSERT(ResultHeld_A, result_valid_o && !result_ready_i |=> result_valid_o && $stable
                            (result_o))
  `CAY_ASSERT(MissRuleZero_A, result_valid_o && !result_o.hit |-> result_o.rule == '0)

endmodule
