// Route bucket form check

`include "cay_assert.svh"

module cay_route_form_check
  import cay_route_pkg::*;
#(
    parameter int unsigned Entries = UpperEntries,
    parameter bit          Upper   = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Staged bucket, entries and pivot length
    input logic                                     check_i,
    input logic [Entries*EntryBits+LengthWidth-1:0] bucket_i,
    input logic [               LevelCodeWidth-1:0] level_i,

    // Form of the bucket captured by the last check
    output logic ok_o
);

  localparam int unsigned PivotLsb = Entries * EntryBits;
  localparam int unsigned ReachWidth = LengthWidth + 1;

  cay_route_entry_t [    Entries-1:0]                  entries;
  logic             [    Entries-1:0][LengthWidth-1:0] lengths;
  logic             [    Entries-1:0]                  valid;
  logic             [LengthWidth-1:0]                  pivot;
  logic             [ ReachWidth-1:0]                  reach;
  logic             [    Entries-1:0]                  entry_ok;
  logic                                                pivot_ok;
  logic             [    Entries-1:0]                  entry_ok_q;
  logic                                                pivot_ok_q;

  // Split the bucket
  assign entries = bucket_i[PivotLsb-1:0];
  assign pivot   = bucket_i[PivotLsb+:LengthWidth];
  assign reach   = ReachWidth'(pivot) + ReachWidth'(SuffixWidth);

  for (genvar e = 0; e < Entries; e++) begin : gen_length
    assign lengths[e] = entries[e].length;
    assign valid[e]   = (entries[e].length != EmptyLength);
  end

  // Check each entry against its successor
  for (genvar e = 0; e < Entries; e++) begin : gen_entry
    logic next_valid;
    logic order_ok;
    logic last;
    logic payload_ok;

    if (e + 1 < Entries) begin : gen_next
      assign next_valid = valid[e+1];
      assign order_ok   = !next_valid || (valid[e] && (lengths[e] >= lengths[e+1]));
    end else begin : gen_final
      assign next_valid = 1'b0;
      assign order_ok   = 1'b1;
    end

    assign last = valid[e] && !next_valid;

    // Payload of an upper entry names a bucket of the next level
    if (Upper) begin : gen_payload
      always_comb begin
        unique case (level_i)
          2'd0: payload_ok = (32'(entries[e].payload) < Level2Buckets);
          2'd1: payload_ok = (32'(entries[e].payload) < Level3Buckets);
          default: payload_ok = (32'(entries[e].payload) < RouteBuckets);
        endcase
      end
    end else begin : gen_any_payload
      assign payload_ok = 1'b1;
    end

    always_comb begin
      entry_ok[e] = order_ok;
      if (valid[e]) begin
        if (lengths[e] > MaxPrefixLength) entry_ok[e] = 1'b0;
        if (ReachWidth'(lengths[e]) > reach) entry_ok[e] = 1'b0;
      end
      if (Upper && valid[e]) begin
        if (lengths[e] < pivot) entry_ok[e] = 1'b0;
        if (last && (lengths[e] != pivot)) entry_ok[e] = 1'b0;
        if (!payload_ok) entry_ok[e] = 1'b0;
      end
    end
  end

  // An upper bucket needs at least its default child
  assign pivot_ok = (pivot <= MaxPrefixLength) && (!Upper || valid[0]);

  // Register the entry results, then reduce them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_ok_q <= '0;
      pivot_ok_q <= 1'b0;
    end else if (check_i) begin
      entry_ok_q <= entry_ok;
      pivot_ok_q <= pivot_ok;
    end
  end

  assign ok_o = pivot_ok_q && (&entry_ok_q);

  // Ignore the suffixes, and the payloads and level of a route bucket
  logic unused_fields;
  if (Upper) begin : gen_unused_upper
    always_comb begin
      unused_fields = 1'b0;
      for (int e = 0; e < Entries; e++) unused_fields ^= ^entries[e].suffix;
    end
  end else begin : gen_unused_route
    always_comb begin
      unused_fields = ^level_i;
      for (int e = 0; e < Entries; e++) begin
        unused_fields ^= ^{entries[e].suffix, entries[e].payload};
      end
    end
  end

  `CAY_ASSERT_INIT(EntriesFit_A, Entries >= 2)
  `CAY_ASSERT_KNOWN(CheckKnown_A, check_i)
  `CAY_ASSERT_KNOWN(BucketKnown_A, check_i ? bucket_i : '0)
  `CAY_ASSERT(UpperLevel_A, check_i && Upper |-> level_i != 2'd3)
  `CAY_ASSERT(HeldWithoutCheck_A, !check_i |=> $stable(ok_o))

  `CAY_COVER(Accepted_C, check_i ##1 ok_o)
  `CAY_COVER(Rejected_C, check_i ##1 !ok_o)
  `CAY_COVER(FullBucket_C, check_i && valid[Entries-1])

endmodule
