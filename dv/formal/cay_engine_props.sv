// Epoch controller proof properties

module cay_engine_props
  import cay_acl_pkg::*;
#(
    parameter int unsigned ReturnBound   = 8,
    parameter int unsigned DrainBound    = ReturnBound + 1,
    parameter int unsigned FlipWaitBound = SlotHoldCycles + 1,
    parameter int unsigned TrieWords     = 4,
    parameter int unsigned TrieResults   = 8,
    parameter bit          EpochChecks   = 1'b1,
    parameter bit          SlotChecks    = 1'b1
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           cmd_valid_i,
    input cay_cmd_entry_t cmd_i,
    input logic           halt_i,
    input logic           flush_i,
    input logic           accept_i,
    input logic           result_fire_i,
    input logic           result_epoch_i,
    input logic           rd_valid_i
);

  localparam int unsigned InFlightWidth = $clog2(ReturnBound + 1) + 1;
  localparam int unsigned HoldWidth = $clog2(SlotHoldCycles + 1);
  localparam int unsigned FlipWaitWidth = $clog2(FlipWaitBound + 2);

  logic                             cmd_ready;
  logic                             slot_req;
  logic                             slot_grant;
  logic                             slot_load;
  cay_slot_ctl_t                    slot_ctl;
  logic          [SlotDataBits-1:0] slot_data;
  cay_slot_ctl_t                    slot_q;
  logic          [SlotDataBits-1:0] slot_data_q;
  logic                             epoch;
  logic                             retire;
  logic                             err_invalid;
  logic                             err_range;
  logic                             err_discarded;
  logic                             busy;
  logic                             drain_pending;

  // Grant every slot in the cycle after its request, as the front end does
  cay_delay_line #(
      .Width(1),
      .Depth(1)
  ) u_grant (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(slot_req),
      .data_o(slot_grant)
  );

  cay_update_engine #(
      .TrieWords  (TrieWords),
      .TrieResults(TrieResults)
  ) u_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd_i),
      .halt_i         (halt_i),
      .flush_i        (flush_i),
      .slot_req_o     (slot_req),
      .slot_grant_i   (slot_grant),
      .slot_load_o    (slot_load),
      .slot_ctl_o     (slot_ctl),
      .slot_data_o    (slot_data),
      .epoch_o        (epoch),
      .retire_o       (retire),
      .accept_i       (accept_i),
      .accept_epoch_i (epoch),
      .result_fire_i  (result_fire_i),
      .result_epoch_i (result_epoch_i),
      .rd_valid_i     (rd_valid_i),
      .err_invalid_o  (err_invalid),
      .err_range_o    (err_range),
      .err_discarded_o(err_discarded),
      .busy_o         (busy),
      .drain_pending_o(drain_pending)
  );

  // Hold the slot in one slot register, as a table group does
  cay_slot_reg #(
      .DataBits(SlotDataBits)
  ) u_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(1'b0),
      .load_i   (slot_load),
      .ctl_i    (slot_ctl),
      .data_i   (slot_data),
      .ctl_o    (slot_q),
      .data_o   (slot_data_q)
  );

  // Decode a FLIP taken with no error pending
  cay_cmd_reg_t command;
  logic         error_pending;
  logic         flip_at_head;
  logic         flip_taken;

  assign command = cay_cmd_reg_t'(cmd_i.payload);
  assign error_pending = halt_i || err_invalid || err_range || err_discarded;
  assign flip_at_head  = cmd_valid_i && (cmd_i.kind == EntryCommand) && (command.opcode == OpFlip)
                       && !command.clear && !error_pending;
  assign flip_taken = flip_at_head && cmd_ready;

  // Count keys in flight per epoch
  logic [              1:0][InFlightWidth-1:0] in_flight;
  logic [InFlightWidth-1:0]                    in_flight_total;

  for (genvar e = 0; e < 2; e++) begin : gen_in_flight
    logic count_up;
    logic count_down;

    assign count_up   = accept_i && (epoch == 1'(e));
    assign count_down = result_fire_i && (result_epoch_i == 1'(e));

    cay_formal_count #(
        .Width(InFlightWidth)
    ) u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .up_i   (count_up),
        .down_i (count_down),
        .count_o(in_flight[e])
    );
  end

  assign in_flight_total = in_flight[0] + in_flight[1];

  // Keep the accepts of the last ReturnBound cycles
  logic [  ReturnBound-1:0] accept_history_q;
  logic [InFlightWidth-1:0] recent_accepts;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= {accept_history_q[ReturnBound-2:0], accept_i};
    end
  end

  always_comb begin
    recent_accepts = '0;
    for (int unsigned i = 0; i < ReturnBound; i++) begin
      recent_accepts = recent_accepts + InFlightWidth'(accept_history_q[i]);
    end
  end

  // Remember the last epoch
  logic last_epoch;

  cay_delay_line #(
      .Width(1),
      .Depth(1)
  ) u_last_epoch (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(epoch),
      .data_o(last_epoch)
  );

  // Mark a flip until its retire
  logic flip_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_open_q <= 1'b0;
    end else if (epoch != last_epoch) begin
      flip_open_q <= 1'b1;
    end else if (retire) begin
      flip_open_q <= 1'b0;
    end
  end

  // Time the slot hold from the request
  logic [HoldWidth-1:0] hold_q;
  logic                 held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (slot_req) begin
      hold_q <= HoldWidth'(1);
    end else if (hold_q == HoldWidth'(SlotHoldCycles)) begin
      hold_q <= '0;
    end else if (hold_q != '0) begin
      hold_q <= hold_q + 1'b1;
    end
  end

  assign held = (hold_q != '0);

  // Count cycles a FLIP waits at the head
  logic                     flip_waiting;
  logic [FlipWaitWidth-1:0] flip_wait;

  assign flip_waiting = flip_at_head && !flush_i && !cmd_ready;

  cay_formal_streak #(
      .Width(FlipWaitWidth)
  ) u_flip_wait (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(flip_waiting),
      .cycles_o(flip_wait)
  );

  `include "cay_formal_reset.svh"

  // Return results of accepted keys only, in key order, each within ReturnBound cycles
  ReturnOnlyAccepted_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !result_fire_i || (in_flight[result_epoch_i] != '0));
  ReturnInOrder_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(result_fire_i && (in_flight[!epoch] != '0))
      || (result_epoch_i == !epoch));
  ReturnInTime_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) in_flight_total <= recent_accepts);

`ifdef FORMAL

  // Hold clk_i low, so that the slot register's clock gate latch passes its enable in the same
  // step. The proofs use one global clock, and formalff -declockgate turns each gated register
  // into one with that enable.
  always_comb begin
    assume (!clk_i);
  end

  // Count drain cycles
  localparam int unsigned DrainWidth = $clog2(DrainBound + 2);

  logic [DrainWidth-1:0] drain_cycles;

  cay_formal_streak #(
      .Width(DrainWidth)
  ) u_drain_cycles (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(drain_pending),
      .cycles_o(drain_cycles)
  );

  // Remember the last cycle and the slot seen at the request
  logic                             flip_taken_q;
  logic                             drain_pending_q;
  cay_slot_ctl_t                    held_ctl_q;
  logic          [SlotDataBits-1:0] held_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_taken_q    <= 1'b0;
      drain_pending_q <= 1'b0;
    end else begin
      flip_taken_q    <= flip_taken;
      drain_pending_q <= drain_pending;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_req) begin
      held_ctl_q  <= slot_q;
      held_data_q <= slot_data_q;
    end
  end

  // Prove the epoch and slot groups in separate runs
  if (EpochChecks) begin : gen_epoch_checks
    RetireDrained_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !retire || (in_flight[!epoch] == '0));
    RetireAfterFlip_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !retire || flip_open_q);
    RetireEndsDrain_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire == (drain_pending_q && !drain_pending));
    EpochOnlyOnFlip_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (epoch == last_epoch) || flip_taken_q);
    FlipChangesEpoch_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !flip_taken_q || (epoch != last_epoch));
    FlipAfterRetire_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !flip_taken || !flip_open_q || retire);
    DrainInTime_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_cycles <= DrainWidth'(DrainBound));
  end

  // Use the drain bound of the epoch proof, so that the slot proof closes by induction
  if (SlotChecks && !EpochChecks) begin : gen_drain_bound
    DrainBounded_M :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        drain_cycles <= DrainWidth'(DrainBound));
  end

  if (SlotChecks) begin : gen_slot_checks
    FlipWaitsForSlot_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !flip_taken || !held);
    NoRequestWhileHeld_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_req || !held);
    RequestCarriesOp_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !slot_req || (slot_q.op inside {SlotWrite, SlotRead}));
    BusStableWhileHeld_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !held || ((slot_q == held_ctl_q) && (slot_data_q == held_data_q)));
    BusEpochNext_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(held || slot_req) || (slot_q.epoch == !epoch));
    FlipStartsInTime_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flip_wait <= FlipWaitWidth'(FlipWaitBound));

    // Tie the hold timer, the wait counter and the slot register to the engine state, for
    // induction
    CopyOpAgrees_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_q.op == u_engine.op_q);
    HoldActive_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !held || (slot_q.op != SlotIdle));
    HoldRange_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q <= HoldWidth'(SlotHoldCycles));
    HoldIdle_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held || u_engine.granted_q || slot_req
        || (slot_q.op == SlotIdle));
    HoldGrant_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (hold_q != HoldWidth'(1)) || (!u_engine.granted_q && slot_grant));
    HoldCount_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (hold_q < HoldWidth'(2)) || (u_engine.granted_q
        && (32'(u_engine.hold_count_q) == 32'(hold_q) - 1)));
    HoldOpen_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (hold_q >= HoldWidth'(2)) || !u_engine.granted_q);
    RequestFresh_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !slot_req || (!held && !u_engine.granted_q
        && (slot_q.op != SlotIdle)));
    SlotOrDrain_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !((slot_q.op != SlotIdle) && drain_pending));
    WaitInSlot_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (slot_q.op == SlotIdle) || (32'(flip_wait) <= 32'(hold_q)));
    WaitInDrain_P :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !drain_pending || (32'(flip_wait) <= 32'(drain_cycles)));
  end

`else

  RetireDrained_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> in_flight[!epoch] == '0);
  RetireAfterFlip_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> flip_open_q);
  RetireEndsDrain_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(drain_pending) |-> retire);
  RetireOnlyAtDrainEnd_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> $fell(drain_pending));
  EpochOnlyOnFlip_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flip_taken |=> $stable(epoch));
  FlipChangesEpoch_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flip_taken |=> $changed(epoch));
  FlipAfterRetire_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flip_taken |-> !(flip_open_q && !retire));
  FlipWaitsForSlot_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_req |=> (!flip_taken) [* SlotHoldCycles]);
  NoRequestWhileHeld_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_req |=> (!slot_req) [* SlotHoldCycles]);
  RequestCarriesOp_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_req |-> slot_q.op inside {SlotWrite, SlotRead});
  BusStableWhileHeld_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_req |=> $stable(
      {slot_q, slot_data_q}
  ) [* SlotHoldCycles]);
  BusEpochNext_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (held || slot_req) |-> slot_q.epoch == !epoch);
  DrainInTime_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_pending [* DrainBound] |=> !drain_pending);
  FlipStartsInTime_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flip_waiting [* FlipWaitBound] |=> !flip_waiting);

  FlipRetired_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && (epoch == 1'b1));
  FlipBehindSlot_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flip_wait > 40);

`endif

endmodule
