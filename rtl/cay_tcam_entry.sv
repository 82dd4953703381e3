// Ternary match entry

`include "cay_assert.svh"

module cay_tcam_entry
  import cay_acl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Update controls, shared by every entry except select_i
    input logic                              select_i,
    input logic                              retire_i,
    input logic                              write_fields_i,
    input logic             [EpochCount-1:0] write_label_i,
    input logic             [EpochCount-1:0] write_valid_i,
    input logic             [EpochCount-1:0] copy_half_i,
    input cay_rule_fields_t                  value_i,
    input cay_rule_fields_t                  care_i,
    input cay_label_pair_t                   label_value_i,
    input cay_label_pair_t                   label_care_i,
    input logic                              wvalid_i,

    // Operands from the bank register
    input cay_search_key_t key_i,
    input cay_label_pair_t cover_i,
    input logic            key_epoch_i,

    output logic                  match_o,
    output logic [EpochCount-1:0] valid_o
);

  logic                              entry_clk;
  logic                              field_clk;
  logic             [EpochCount-1:0] valid_q;
  cay_rule_fields_t                  value_q;
  cay_rule_fields_t                  care_q;
  cay_label_pair_t  [EpochCount-1:0] label_value_q;
  cay_label_pair_t  [EpochCount-1:0] label_care_q;
  cay_label_pair_t                   label_value;
  cay_label_pair_t                   label_care;
  logic                              fields_miss;
  logic                              label_miss;

  // Open the entry clock for its own writes and for the retire copy
  cay_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (select_i | retire_i),
      .test_en_i(test_en_i),
      .clk_o    (entry_clk)
  );

  // Open the field clock for field writes only, because the retire copy
  // leaves the shared fields as they are
  cay_clock_gate u_field_gate (
      .clk_i    (clk_i),
      .en_i     (select_i & write_fields_i),
      .test_en_i(test_en_i),
      .clk_o    (field_clk)
  );

  // Store valid bits per epoch
  for (genvar h = 0; h < EpochCount; h++) begin : gen_half
    always_ff @(posedge entry_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[h] <= 1'b0;
      end else if (select_i && write_valid_i[h]) begin
        valid_q[h] <= wvalid_i;
      end else if (copy_half_i[h]) begin
        valid_q[h] <= valid_q[1-h];
      end
    end

    always_ff @(posedge entry_clk) begin
      if (select_i && write_label_i[h]) begin
        label_value_q[h] <= label_value_i;
        label_care_q[h]  <= label_care_i;
      end else if (copy_half_i[h]) begin
        label_value_q[h] <= label_value_q[1-h];
        label_care_q[h]  <= label_care_q[1-h];
      end
    end
  end

  // Store shared fields
  always_ff @(posedge field_clk) begin
    if (select_i && write_fields_i) begin
      value_q <= value_i;
      care_q  <= care_i;
    end
  end

  // Compare against the key's epoch half
  assign label_value = key_epoch_i ? label_value_q[1] : label_value_q[0];
  assign label_care = key_epoch_i ? label_care_q[1] : label_care_q[0];

  assign fields_miss = |((key_i.fields ^ value_q) & care_q);

  // A cared label bit past the key's label length never matches, so that the
  // zero padding of a short label cannot stand in for a longer label.
  assign label_miss = |(label_care & ((key_i.labels ^ label_value) | ~cover_i));

  assign match_o = valid_q[key_epoch_i] & ~fields_miss & ~label_miss;
  assign valid_o = valid_q;

  `CAY_ASSERT(WriteNotRetire_A, !(select_i && retire_i))

endmodule
