// Route slot register

`include "cay_assert.svh"

module cay_route_slot_reg
  import cay_route_pkg::*;
#(
    parameter int unsigned DataBits  = UpperWordBits,
    parameter int unsigned Words     = Level1Buckets,
    parameter int unsigned MarkerAge = 0,
    parameter bit          ResetData = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // From the engine
    input logic                           load_i,
    input cay_route_slot_t                slot_i,
    input logic            [DataBits-1:0] data_i,

    // Marker at the access point
    input  logic marker_i,
    output logic take_o,

    // Held slot
    output cay_route_slot_t                slot_o,
    output logic            [DataBits-1:0] data_o,
    output logic                           pending_o
);

  logic                           load_clk;
  cay_route_slot_t                slot_q;
  logic            [DataBits-1:0] data_q;
  logic                           pending_q;
  logic                           armed;

  // Load the slot only with a command
  cay_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (load_i),
      .test_en_i(test_en_i),
      .clk_o    (load_clk)
  );

  always_ff @(posedge load_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q.op    <= SlotNone;
      slot_q.index <= '0;
    end else begin
      slot_q <= slot_i;
    end
  end

  // Reset the data only where the unit asks for it. A bucket word is left
  // without reset, because every use of it follows a load.
  if (ResetData) begin : gen_data_reset
    always_ff @(posedge load_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        data_q <= '0;
      end else begin
        data_q <= data_i;
      end
    end
  end else begin : gen_data_hold
    always_ff @(posedge load_clk) begin
      data_q <= data_i;
    end
  end

  // Count the cycles since the load. A marker that arrives within MarkerAge
  // cycles of the load was admitted before it, so it belongs to the previous
  // command and passes by.
  if (MarkerAge > 0) begin : gen_age
    localparam int unsigned AgeWidth = $clog2(MarkerAge + 1);

    logic [AgeWidth-1:0] age_q;

    assign armed = (age_q == AgeWidth'(MarkerAge));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q <= AgeWidth'(MarkerAge);
      end else if (load_i) begin
        age_q <= '0;
      end else if (!armed) begin
        age_q <= age_q + 1'b1;
      end
    end

    `CAY_COVER(OldMarkerPassed_C, marker_i && pending_q && !armed)
  end else begin : gen_no_age
    assign armed = 1'b1;
  end

  // Hold the slot until a marker takes it
  assign take_o = marker_i && pending_q && armed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (load_i) begin
      pending_q <= 1'b1;
    end else if (take_o) begin
      pending_q <= 1'b0;
    end
  end

  assign slot_o    = slot_q;
  assign data_o    = data_q;
  assign pending_o = pending_q;

  // Check loads
  `CAY_ASSERT_KNOWN(LoadKnown_A, load_i)
  `CAY_ASSERT(LoadWhenFree_A, load_i |-> !pending_q)
  `CAY_ASSERT(LoadHasOperation_A, load_i |-> (slot_i.op inside {SlotWrite, SlotRead}))
  `CAY_ASSERT(SlotIndexInRange_A, pending_q |-> 32'(slot_q.index) < Words)

  // Check the hold and the take
  `CAY_ASSERT(SlotHeldWhilePending_A, pending_q && $past(pending_q) && !test_en_i |-> $stable
                                      ({slot_q, data_q}))
  `CAY_ASSERT(TakeClearsPending_A, take_o |=> !pending_q)
  `CAY_ASSERT(PendingClearsByMarker_A, $fell(pending_q) |-> $past(take_o))

endmodule
