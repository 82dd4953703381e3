// Label trie

`include "cay_assert.svh"

module cay_label_trie
  import cay_acl_pkg::*;
#(
    parameter bit          Direction = 1'b0,
    parameter int unsigned Words     = StageWords,
    parameter int unsigned Results   = ResultEntries
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             test_en_i,
    input  logic                             epoch_i,
    input  cay_pipe_ctl_t                    ctl_i,
    input  logic          [   AddrWidth-1:0] addr_i,
    output cay_label_t                       label_o,
    input  logic                             slot_load_i,
    input  cay_slot_ctl_t                    slot_ctl_i,
    input  logic          [TrieSlotBits-1:0] slot_data_i,
    input  logic                             retire_i,
    output logic                             rd_valid_o,
    output logic          [TrieReadBits-1:0] rd_data_o,
    output logic                             epoch_fault_o
);

  localparam cay_table_e RootTable = Direction ? TableDstRoot : TableSrcRoot;
  localparam cay_table_e TrieTable = Direction ? TableDstTrie : TableSrcTrie;
  localparam cay_table_e ResultTable = Direction ? TableDstResult : TableSrcResult;

  // Walk state entering each stage, the last entry feeds the result table.
  // The result table takes no address or child, because the walk has ended.
  /* verilator lint_off UNUSEDSIGNAL */
  cay_walk_t [StageCount:1] state;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot registers, near and far half
  cay_slot_ctl_t slot_near_q;
  logic [TrieNearSlotBits-1:0] slot_near_data_q;
  cay_slot_ctl_t slot_far_q;
  logic [TrieFarSlotBits-1:0] slot_far_data_q;

  // Read-back returns
  logic root_rd_valid;
  logic [TrieRootBits-1:0] root_rd_data;
  logic [StageCount-1:1] stage_rd_valid;
  logic [StageCount-1:1][TrieWordWidth-1:0] stage_rd_data;
  logic result_rd_valid;
  logic [TrieResultBits-1:0] result_rd_data;
  logic [TrieWordWidth-1:0] stage_rd_merged;

  // Load both slot copies from the engine. The near copy serves the root and
  // stages 1 to SlotNearStages, the far copy the later stages and the results.
  cay_slot_reg #(
      .DataBits(TrieNearSlotBits)
  ) u_slot_near (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .load_i   (slot_load_i),
      .ctl_i    (slot_ctl_i),
      .data_i   (slot_data_i[TrieNearSlotBits-1:0]),
      .ctl_o    (slot_near_q),
      .data_o   (slot_near_data_q)
  );

  cay_slot_reg #(
      .DataBits(TrieFarSlotBits)
  ) u_slot_far (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .load_i   (slot_load_i),
      .ctl_i    (slot_ctl_i),
      .data_i   (slot_data_i[TrieFarSlotBits-1:0]),
      .ctl_o    (slot_far_q),
      .data_o   (slot_far_data_q)
  );

  // Root
  cay_trie_root u_root (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .table_i    (RootTable),
      .epoch_i    (epoch_i),
      .retire_i   (retire_i),
      .slot_i     (slot_near_q),
      .slot_data_i(slot_near_data_q[TrieRootBits-1:0]),
      .ctl_i      (ctl_i),
      .addr_i     (addr_i),
      .state_o    (state[1]),
      .rd_valid_o (root_rd_valid),
      .rd_data_o  (root_rd_data)
  );

  // SRAM stages. Each stage takes its number and table on ports, not as
  // parameters, so that every stage of both tries is the same module and
  // synthesis maps it once.
  for (genvar s = 1; s < StageCount; s++) begin : gen_stage
    cay_slot_ctl_t slot;
    logic [TrieWordWidth-1:0] slot_data;

    // Take the slot copy of this half
    if (s <= SlotNearStages) begin : gen_near
      assign slot      = slot_near_q;
      assign slot_data = slot_near_data_q[TrieWordWidth-1:0];
    end else begin : gen_far
      assign slot      = slot_far_q;
      assign slot_data = slot_far_data_q[TrieWordWidth-1:0];
    end

    cay_trie_stage #(
        .Words(Words)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .stage_i    (StageIndexWidth'(s)),
        .table_i    (TrieTable),
        .slot_i     (slot),
        .slot_data_i(slot_data),
        .state_i    (state[s]),
        .state_o    (state[s+1]),
        .rd_valid_o (stage_rd_valid[s]),
        .rd_data_o  (stage_rd_data[s])
    );
  end

  // Result table
  cay_trie_result #(
      .Results(Results)
  ) u_result (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .table_i      (ResultTable),
      .slot_i       (slot_far_q),
      .slot_data_i  (slot_far_data_q[TrieResultBits-1:0]),
      .ctl_i        (state[StageCount].flags.ctl),
      .hit_i        (state[StageCount].flags.hit),
      .take_i       (state[StageCount].flags.take),
      .match_base_i (state[StageCount].data.match_base),
      .match_rank_i (state[StageCount].data.match_rank),
      .match_kept_i (state[StageCount].data.match_kept),
      .fault_i      (state[StageCount].flags.fault),
      .label_o      (label_o),
      .epoch_fault_o(epoch_fault_o),
      .rd_valid_o   (result_rd_valid),
      .rd_data_o    (result_rd_data)
  );

  // Merge read-back returns, idle sources drive zero
  always_comb begin
    stage_rd_merged = '0;
    for (int unsigned s = 1; s < StageCount; s++) begin
      stage_rd_merged |= stage_rd_data[s];
    end
  end

  assign rd_valid_o = root_rd_valid || (|stage_rd_valid) || result_rd_valid;
  assign rd_data_o = TrieReadBits'(root_rd_data) | TrieReadBits'(stage_rd_merged)
                   | TrieReadBits'(result_rd_data);

  `CAY_ASSERT_INIT(AddrBytesMatchStages_A, AddrWidth == 8 * StageCount)
  `CAY_ASSERT_INIT(RootFitsBus_A, TrieRootBits <= StagingBits)

  `CAY_ASSERT(OneReadReturn_A, $onehot0({root_rd_valid, stage_rd_valid, result_rd_valid}))
  `CAY_ASSERT(ReadDataQuiet_A, !rd_valid_o |-> rd_data_o == '0)
  `CAY_ASSERT(
      TrieSlotStage_A,
      ctl_i.slot && (slot_near_q.op != SlotIdle) && (slot_near_q.table_id == TrieTable) |-> slot_near_q.index[StageAddrWidth+:StageIndexWidth] != '0)
  `CAY_ASSERT(LabelLength_A, label_o.len <= LabelLenWidth'(LabelWidth))
  `CAY_ASSERT(LabelZeroForBubbles_A, !$past(state[StageCount].flags.ctl.valid, 2)
                                     |-> (label_o == '0 && !epoch_fault_o))
  `CAY_ASSERT_KNOWN(EpochFaultKnown_A, epoch_fault_o)
  `CAY_ASSERT_KNOWN(RdValidKnown_A, rd_valid_o)

endmodule
