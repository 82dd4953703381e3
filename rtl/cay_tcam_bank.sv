// Ternary match bank

`include "cay_assert.svh"

module cay_tcam_bank
  import cay_acl_pkg::*;
#(
    // Entries present, the rest never hit and read back invalid
    parameter int unsigned Entries = BankEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Key operands, loaded only for keys that enable this bank
    input logic            load_i,
    input cay_search_key_t key_i,
    input cay_label_pair_t cover_i,
    input logic            key_epoch_i,

    // Entry updates, taken one cycle ahead of the write
    input logic                                   request_i,
    input logic                                   write_i,
    input logic             [EntryIndexWidth-1:0] entry_i,
    input logic                                   write_fields_i,
    input logic             [     EpochCount-1:0] write_label_i,
    input logic             [     EpochCount-1:0] write_valid_i,
    input cay_rule_fields_t                       value_i,
    input cay_rule_fields_t                       care_i,
    input cay_label_pair_t                        label_value_i,
    input cay_label_pair_t                        label_care_i,
    input logic                                   wvalid_i,

    // Retire copy, applied one cycle later
    input logic                  retire_i,
    input logic [EpochCount-1:0] copy_half_i,

    // Valid bits of the requested entry, for read-back
    output logic [EpochCount-1:0] entry_valid_o,

    // Hits, one cycle after the operands
    output logic [BankEntries-1:0] hits_o
);

  logic                                                   active_q;
  logic                                                   operand_clk;
  cay_search_key_t                                        key_q;
  cay_label_pair_t                                        cover_q;
  logic                                                   epoch_q;
  logic                                                   request_clk;
  logic                                                   write_q;
  logic             [EntryIndexWidth-1:0]                 entry_q;
  logic                                                   write_fields_q;
  logic             [     EpochCount-1:0]                 write_label_q;
  logic             [     EpochCount-1:0]                 write_valid_q;
  cay_rule_fields_t                                       value_q;
  cay_rule_fields_t                                       care_q;
  cay_label_pair_t                                        label_value_q;
  cay_label_pair_t                                        label_care_q;
  logic                                                   wvalid_q;
  logic                                                   retire_q;
  logic             [     EpochCount-1:0]                 copy_half_q;
  logic             [    BankEntries-1:0]                 select;
  logic             [    BankEntries-1:0]                 match;
  logic             [    BankEntries-1:0][EpochCount-1:0] entry_valid;
  logic             [    BankEntries-1:0]                 hits_q;

  // Hold operands so a disabled bank does not toggle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= load_i;
    end
  end

  cay_clock_gate u_operand_gate (
      .clk_i    (clk_i),
      .en_i     (load_i),
      .test_en_i(test_en_i),
      .clk_o    (operand_clk)
  );

  always_ff @(posedge operand_clk) begin
    if (load_i) begin
      key_q   <= key_i;
      cover_q <= cover_i;
      epoch_q <= key_epoch_i;
    end
  end

  // Register the update here, so that the slot bus drives one load per bank
  // and each bank register drives its own entries
  cay_clock_gate u_request_gate (
      .clk_i    (clk_i),
      .en_i     (request_i),
      .test_en_i(test_en_i),
      .clk_o    (request_clk)
  );

  always_ff @(posedge request_clk) begin
    if (request_i) begin
      entry_q        <= entry_i;
      write_fields_q <= write_fields_i;
      write_label_q  <= write_label_i;
      write_valid_q  <= write_valid_i;
      value_q        <= value_i;
      care_q         <= care_i;
      label_value_q  <= label_value_i;
      label_care_q   <= label_care_i;
      wvalid_q       <= wvalid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q     <= 1'b0;
      retire_q    <= 1'b0;
      copy_half_q <= '0;
    end else begin
      write_q     <= request_i && write_i;
      retire_q    <= retire_i;
      copy_half_q <= copy_half_i;
    end
  end

  // Decode the written entry
  always_comb begin
    select = '0;
    select[entry_q] = write_q;
  end

  // Instantiate entries
  for (genvar e = 0; e < Entries; e++) begin : gen_entry
    cay_tcam_entry u_entry (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .test_en_i     (test_en_i),
        .select_i      (select[e]),
        .retire_i      (retire_q),
        .write_fields_i(write_fields_q),
        .write_label_i (write_label_q),
        .write_valid_i (write_valid_q),
        .copy_half_i   (copy_half_q),
        .value_i       (value_q),
        .care_i        (care_q),
        .label_value_i (label_value_q),
        .label_care_i  (label_care_q),
        .wvalid_i      (wvalid_q),
        .key_i         (key_q),
        .cover_i       (cover_q),
        .key_epoch_i   (epoch_q),
        .match_o       (match[e]),
        .valid_o       (entry_valid[e])
    );
  end

  for (genvar e = Entries; e < BankEntries; e++) begin : gen_absent
    assign match[e]       = 1'b0;
    assign entry_valid[e] = '0;
  end

  // Register hits, none for a disabled bank
  always_ff @(posedge clk_i) begin
    hits_q <= active_q ? match : '0;
  end

  assign hits_o        = hits_q;
  assign entry_valid_o = entry_valid[entry_q];

  `CAY_ASSERT_INIT(EntriesInRange_A, (Entries >= 1) && (Entries <= BankEntries))
  `CAY_ASSERT(OneEntryWritten_A, $onehot0(select))
  `CAY_ASSERT(WriteNotRetire_A, !(write_q && retire_q))
  `CAY_ASSERT(NoHitsWhenIdle_A, !$past(active_q) |-> hits_q == '0)

endmodule
