// Ternary match array

`include "cay_assert.svh"

module cay_tcam_array
  import cay_acl_pkg::*;
#(
    // Banks and entries per bank present, for reduced layout runs
    parameter int unsigned Banks     = BankCount,
    parameter int unsigned BankRules = BankEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,
    input logic epoch_i,

    // Key parts at the assembly step
    input cay_side_t                   side_i,
    input cay_label_t                  src_label_i,
    input cay_label_t                  dst_label_i,
    input logic       [RangeCount-1:0] src_range_i,
    input logic       [RangeCount-1:0] dst_range_i,

    // Update slots
    input  logic                              slot_load_i,
    input  cay_slot_ctl_t                     slot_ctl_i,
    input  logic          [ArraySlotBits-1:0] slot_data_i,
    input  logic                              retire_i,
    output logic                              rd_valid_o,
    output logic          [ArrayReadBits-1:0] rd_data_o,

    // Hits to the resolve
    output cay_match_t match_o,

    // Lookup statistics
    output logic                    lookup_o,
    output logic [BankIndexWidth:0] lookup_banks_o
);

  localparam int unsigned CountWidth = BankIndexWidth + 1;

  cay_search_key_t                                       key;
  cay_label_pair_t                                       key_cover;
  logic            [     CountWidth-1:0]                 bank_count;
  cay_pipe_ctl_t                                         operand_ctl_q;
  logic            [       TagWidth-1:0]                 operand_tag_q;
  cay_pipe_ctl_t                                         hit_ctl_q;
  logic            [       TagWidth-1:0]                 hit_tag_q;
  logic                                                  lookup_q;
  logic            [     CountWidth-1:0]                 lookup_banks_q;
  cay_slot_ctl_t                                         slot_q;
  logic            [  ArraySlotBits-1:0]                 slot_data_q;
  logic                                                  rule_slot;
  logic                                                  slot_here;
  logic                                                  write_rule;
  logic                                                  write_valid_only;
  logic                                                  read_valid;
  logic                                                  write_any;
  logic            [ RuleIndexWidth-1:0]                 slot_index;
  logic            [ BankIndexWidth-1:0]                 slot_bank;
  logic            [EntryIndexWidth-1:0]                 slot_entry;
  cay_rule_write_t                                       wdata;
  logic                                                  wvalid;
  logic            [     EpochCount-1:0]                 write_label;
  logic            [     EpochCount-1:0]                 write_valid;
  logic            [     EpochCount-1:0]                 copy_half;
  logic            [      BankCount-1:0][EpochCount-1:0] bank_valid;
  logic            [      RuleCount-1:0]                 bank_hits;
  logic                                                  read_bank_q;
  logic            [ BankIndexWidth-1:0]                 read_bank_index_q;
  logic            [      BankCount-1:0][EpochCount-1:0] read_bank_valid_q;
  logic                                                  rd_valid_q;
  logic            [     EpochCount-1:0]                 rd_bits_q;

  // Assemble the search key
  assign key.labels.src       = src_label_i.label;
  assign key.labels.dst       = dst_label_i.label;
  assign key.fields.src_port  = side_i.src_port;
  assign key.fields.dst_port  = side_i.dst_port;
  assign key.fields.src_range = src_range_i;
  assign key.fields.dst_range = dst_range_i;
  assign key.fields.next_hdr  = side_i.next_hdr;
  assign key.fields.tcp_flags = side_i.tcp_flags;
  assign key.fields.dscp      = side_i.dscp;
  assign key.fields.vrf       = side_i.vrf;

  // Cover the first len label bits, counted from the MSB
  assign key_cover.src        = ~({LabelWidth{1'b1}} >> src_label_i.len);
  assign key_cover.dst        = ~({LabelWidth{1'b1}} >> dst_label_i.len);

  // Count the banks this key enables
  always_comb begin
    bank_count = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_count = bank_count + CountWidth'(side_i.bank_mask[b]);
    end
  end

  // Carry control and tag beside the operands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_ctl_q  <= '0;
      hit_ctl_q      <= '0;
      lookup_q       <= 1'b0;
      lookup_banks_q <= '0;
    end else begin
      operand_ctl_q  <= side_i.ctl;
      hit_ctl_q      <= operand_ctl_q;
      lookup_q       <= side_i.ctl.valid;
      lookup_banks_q <= side_i.ctl.valid ? bank_count : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    operand_tag_q <= side_i.tag;
    hit_tag_q     <= operand_tag_q;
  end

  // Hold the slot beside the banks
  cay_slot_reg #(
      .DataBits(ArraySlotBits)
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

  // Hand a rule slot to its bank one step ahead of the compare step. The bank
  // registers it and writes at the compare step, as a key would compare.
  // The write kind is decoded without the marker, because request_i carries it.
  assign rule_slot = slot_decode(
      side_i.ctl.slot, slot_q, slot_q.table_id inside {TableRule, TableRuleValid}
  ).here;
  assign write_rule = slot_decode(1'b1, slot_q, slot_q.table_id == TableRule).write;
  assign write_valid_only = slot_decode(1'b1, slot_q, slot_q.table_id == TableRuleValid).write;
  assign write_any = write_rule || write_valid_only;

  // Read valid bits at the compare step
  assign slot_here = slot_decode(operand_ctl_q.slot, slot_q, 1'b1).here;
  assign read_valid = slot_decode(
      operand_ctl_q.slot, slot_q, slot_q.table_id == TableRuleValid
  ).read;

  assign slot_index = slot_q.index[RuleIndexWidth-1:0];
  assign slot_bank = slot_index[RuleIndexWidth-1-:BankIndexWidth];
  assign slot_entry = slot_index[EntryIndexWidth-1:0];

  assign wdata = slot_data_q[RuleWriteBits-1:0];
  assign wvalid = write_rule ? wdata.valid : slot_data_q[0];

  // Select the halves written and copied
  for (genvar h = 0; h < EpochCount; h++) begin : gen_half
    localparam bit Half = (h == 1);

    assign write_label[h] = write_rule && (slot_q.epoch == Half);
    assign write_valid[h] = write_any && (slot_q.epoch == Half);
    assign copy_half[h]   = retire_i && (epoch_i != Half);
  end

  // Instantiate banks
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    localparam logic [BankIndexWidth-1:0] BankId = BankIndexWidth'(unsigned'(b));

    cay_tcam_bank #(
        .Entries(BankRules)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .test_en_i     (test_en_i),
        .load_i        (side_i.ctl.valid && side_i.bank_mask[b]),
        .key_i         (key),
        .cover_i       (key_cover),
        .key_epoch_i   (side_i.ctl.epoch),
        .request_i     (rule_slot && (slot_bank == BankId)),
        .write_i       (write_any),
        .entry_i       (slot_entry),
        .write_fields_i(write_rule),
        .write_label_i (write_label),
        .write_valid_i (write_valid),
        .value_i       (wdata.value),
        .care_i        (wdata.care),
        .label_value_i (wdata.label_value),
        .label_care_i  (wdata.label_care),
        .wvalid_i      (wvalid),
        .retire_i      (retire_i),
        .copy_half_i   (copy_half),
        .entry_valid_o (bank_valid[b]),
        .hits_o        (bank_hits[b*BankEntries+:BankEntries])
    );
  end

  for (genvar b = Banks; b < BankCount; b++) begin : gen_absent
    assign bank_valid[b]                         = '0;
    assign bank_hits[b*BankEntries+:BankEntries] = '0;
  end

  // Read valid bits in two steps, bank then array
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= 1'b0;
      rd_valid_q  <= 1'b0;
      rd_bits_q   <= '0;
    end else begin
      read_bank_q <= read_valid;
      rd_valid_q  <= read_bank_q;
      rd_bits_q   <= read_bank_q ? read_bank_valid_q[read_bank_index_q] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid) begin
      read_bank_valid_q <= bank_valid;
      read_bank_index_q <= slot_bank;
    end
  end

  assign rd_valid_o     = rd_valid_q;
  assign rd_data_o      = rd_bits_q;

  // Drive the match word
  assign match_o.ctl    = hit_ctl_q;
  assign match_o.tag    = hit_tag_q;
  assign match_o.hits   = bank_hits;

  assign lookup_o       = lookup_q;
  assign lookup_banks_o = lookup_banks_q;

  // Sink the slot flag that no table here uses
  logic unused_slot_bits;
  assign unused_slot_bits = ^{slot_q.clear};

  `CAY_ASSERT_INIT(BanksInRange_A, (Banks >= 1) && (Banks <= BankCount))
  `CAY_ASSERT(SideSlotNotKey_A, !(side_i.ctl.valid && side_i.ctl.slot))
  `CAY_ASSERT(SrcLenInRange_A, side_i.ctl.valid |-> src_label_i.len <= LabelLenWidth'(LabelWidth))
  `CAY_ASSERT(DstLenInRange_A, side_i.ctl.valid |-> dst_label_i.len <= LabelLenWidth'(LabelWidth))
  `CAY_ASSERT(
      SlotIndexInRange_A,
      slot_here && (slot_q.table_id inside {TableRule, TableRuleValid}) |-> slot_q.index < CmdIndexWidth'(RuleCount))
  `CAY_ASSERT(NoRuleRead_A,
              !(slot_here && (slot_q.op == SlotRead) && (slot_q.table_id == TableRule)))
  `CAY_ASSERT(RuleSlotNotRetire_A, !(rule_slot && retire_i))
  `CAY_ASSERT(ReadDataQuiet_A, !rd_valid_o |-> rd_data_o == '0)
  `CAY_ASSERT(ReadPulse_A, rd_valid_o |=> !rd_valid_o)
  `CAY_ASSERT(MatchCtlKnown_A, !$isunknown(match_o.ctl))
  `CAY_ASSERT(NoHitsForSlot_A, !match_o.ctl.valid |-> match_o.hits == '0)

endmodule
