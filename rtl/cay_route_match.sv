// Bucket compare and parity check

`include "cay_assert.svh"

module cay_route_match
  import cay_route_pkg::*;
#(
    parameter int unsigned WordBits = UpperWordBits,
    parameter int unsigned Entries  = UpperEntries
) (
    input  logic [ WordBits-1:0] word_i,
    input  logic [AddrWidth-1:0] addr_i,
    output logic [  Entries-1:0] match_o,
    output logic                 parity_error_o
);

  localparam int unsigned ParityBits = WordBits / ParityGroupBits;
  localparam int unsigned DataBits = WordBits - ParityBits;
  localparam int unsigned PivotLsb = EntryBits * Entries;
  localparam int unsigned CountWidth = $clog2(SuffixWidth + 1);

  logic [LengthWidth-1:0] pivot;
  // Only the upper half of the shifted address is compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  AddrWidth-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SuffixWidth-1:0] window;
  logic [ ParityBits-1:0] group_error;

  // Select the key's window below the pivot, zero past the last address bit
  assign pivot   = word_i[PivotLsb+:LengthWidth];
  assign shifted = addr_i << pivot;
  assign window  = shifted[AddrWidth-1-:SuffixWidth];

  // Compare every entry on its first L-P suffix bits
  for (genvar e = 0; e < Entries; e++) begin : gen_entry
    cay_route_entry_t                   entry;
    logic             [ CountWidth-1:0] count;
    logic             [SuffixWidth-1:0] care;
    logic             [LengthWidth-1:0] excess;

    assign entry  = cay_route_entry_t'(word_i[EntryBits*e+:EntryBits]);
    assign excess = entry.length - pivot;

    // Clamp L-P to the suffix width, and to zero for an entry at or above the pivot
    always_comb begin
      if (entry.length <= pivot) begin
        count = '0;
      end else if (excess >= LengthWidth'(SuffixWidth)) begin
        count = CountWidth'(SuffixWidth);
      end else begin
        count = CountWidth'(excess);
      end
    end

    assign care = ~({SuffixWidth{1'b1}} >> count);
    assign match_o[e] = (entry.length != EmptyLength) && !(|((window ^ entry.suffix) & care));

    // The payload is selected a stage later
    logic unused_payload;
    assign unused_payload = ^entry.payload;
  end

  // Check even parity of every 128-bit group
  for (genvar g = 0; g < ParityBits; g++) begin : gen_parity
    localparam int unsigned First = g * ParityGroupBits;
    localparam int unsigned Bits = (First + ParityGroupBits <= DataBits) ? ParityGroupBits
                                                                          : DataBits - First;

    assign group_error[g] = (^word_i[First+:Bits]) ^ word_i[DataBits+g];
  end

  assign parity_error_o = |group_error;

  `CAY_ASSERT_INIT(WordFits_A, PivotLsb + LengthWidth <= DataBits)
  `CAY_ASSERT_INIT(
      GroupsCoverWord_A,
      (ParityBits * ParityGroupBits == WordBits) && (DataBits > (ParityBits - 1) * ParityGroupBits))

endmodule
