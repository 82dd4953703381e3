// Route update engine

`include "cay_assert.svh"

module cay_route_engine
  import cay_route_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Command FIFO head
    input  logic                  cmd_valid_i,
    input  cay_route_fifo_entry_t cmd_i,
    output logic                  cmd_pop_o,
    input  logic                  halt_i,
    input  logic                  flush_i,

    // Status
    output cay_route_cmd_errors_t errors_o,
    output logic                  busy_o,
    output logic                  init_done_o,

    // Read-back registers
    output logic                             readback_done_o,
    input  logic [StagingWordIndexWidth-1:0] readback_word_i,
    output logic [             RegWidth-1:0] readback_data_o,

    // Slots
    output logic                                slot_req_o,
    output logic            [   TableCount-1:0] slot_load_o,
    output cay_route_slot_t                     slot_o,
    output logic            [UpperWordBits-1:0] slot_data_o,
    input  logic                                slot_done_i,
    input  logic            [UpperWordBits-1:0] read_data_i,

    // VRF table clear after reset
    output logic                vrf_clear_o,
    output logic [VrfWidth-1:0] vrf_clear_index_o
);

  // Bucket word layout
  localparam int unsigned UpperCheckBits = UpperEntries * EntryBits + LengthWidth;
  localparam int unsigned RouteCheckBits = RouteEntries * EntryBits + LengthWidth;
  localparam int unsigned UpperDataBits = UpperWordBits - UpperParityBits;
  localparam int unsigned RouteDataBits = RouteWordBits - RouteParityBits;
  localparam int unsigned UpperReservedBits = UpperDataBits - UpperCheckBits;
  localparam logic [LevelCodeWidth-1:0] RouteLevel = LevelCodeWidth'(TableRoute);
  localparam logic [VrfWidth-1:0] LastVrf = VrfWidth'(VrfCount - 1);

  // Decode the head
  cay_route_cmd_t                                            command;
  logic                                                      is_write_bucket;
  logic                                                      is_write_vrf;
  logic                                                      is_read_bucket;
  logic                                                      is_read_vrf;
  logic                                                      known;
  logic                                                      index_over;
  logic                                                      range_bad;
  cay_route_vrf_entry_t                                      vrf_entry;

  // Pop and start
  logic                                                      halt;
  logic                                                      slot_busy;
  logic                                                      pop;
  logic                                                      discard;
  logic                                                      data_write;
  logic                                                      command_pop;
  logic                                                      invalid;
  logic                                                      out_of_range;
  logic                                                      start;
  logic                                                      check;
  logic                                                      form_ok;
  logic                                                      form_fail;
  logic                                                      load;
  logic                                                      capture;

  // Registers
  logic                  [   StagingWords-1:0][RegWidth-1:0] staging_q;
  logic                  [  UpperWordBits-1:0]               staging_bits;
  logic                                                      pending_q;
  cay_route_table_e                                          pending_table_q;
  cay_route_slot_t                                           pending_slot_q;
  logic                                                      pending_check_q;
  logic                                                      pending_route_q;
  cay_route_vrf_entry_t                                      pending_vrf_q;
  logic                  [UpperParityBits-1:0]               upper_parity_q;
  logic                  [RouteParityBits-1:0]               route_parity_q;
  logic                                                      flight_q;
  logic                                                      flight_read_q;
  logic                                                      slot_req_q;
  logic                                                      readback_done_q;
  logic                  [  UpperWordBits-1:0]               readback_q;
  cay_route_cmd_errors_t                                     errors_q;
  logic                                                      clearing_q;
  logic                  [       VrfWidth-1:0]               clear_index_q;
  logic                                                      init_done_q;

  assign command = cay_route_cmd_t'(cmd_i.value);
  assign is_write_bucket = (command.opcode == OpWriteBucket);
  assign is_write_vrf = (command.opcode == OpWriteVrf);
  assign is_read_bucket = (command.opcode == OpReadBucket);
  assign is_read_vrf = (command.opcode == OpReadVrf);
  assign known = is_write_bucket || is_write_vrf || is_read_bucket || is_read_vrf;

  // Check the bucket index against its level, for a valid VRF entry too
  assign index_over = (32'(command.index) >= level_buckets(command.level));
  assign range_bad = index_over
                  && (is_write_bucket || is_read_bucket || (is_write_vrf && command.valid));

  // Build the VRF entry with even parity
  always_comb begin
    vrf_entry.valid  = command.valid;
    vrf_entry.level  = command.valid ? command.level : '0;
    vrf_entry.index  = command.valid ? command.index : '0;
    vrf_entry.parity = ^{vrf_entry.index, vrf_entry.level, vrf_entry.valid};
  end

  // Halt on the error of the last cycle and on a failed form check in this one, because the
  // STATUS bit that raises halt_i is set in the window one cycle after errors_o.
  assign form_fail = pending_q && pending_check_q && !form_ok;
  assign halt = halt_i || (|errors_q) || form_fail;
  assign slot_busy = pending_q || flight_q;

  // Take a slot command only when no other one is in flight, and anything under halt
  assign cmd_pop_o = cmd_valid_i && !flush_i
                  && (halt || cmd_i.is_data || !known || range_bad || !slot_busy);

  assign pop = cmd_pop_o;
  assign discard = pop && halt;
  assign data_write = pop && !halt && cmd_i.is_data;
  assign command_pop = pop && !halt && !cmd_i.is_data;
  assign invalid = command_pop && !known;
  assign out_of_range = command_pop && known && range_bad;
  assign start = command_pop && known && !range_bad;

  // Capture the check and parity of every WRITE_BUCKET at the head while no slot command is busy,
  // started or not. This keeps the halt and range logic off the capture enables, and the
  // captured results are read only after a start.
  assign check = cmd_valid_i && !cmd_i.is_data && is_write_bucket && !slot_busy;

  // Stage DATA words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= '0;
    end else if (flush_i) begin
      staging_q <= '0;
    end else if (data_write) begin
      staging_q[cmd_i.word] <= cmd_i.value;
    end
  end

  assign staging_bits = staging_q;

  // Check the form of the staged bucket in both formats
  logic upper_ok;
  logic route_ok;

  cay_route_form_check #(
      .Entries(UpperEntries),
      .Upper  (1'b1)
  ) u_upper_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .check_i (check && (command.level != RouteLevel)),
      .bucket_i(staging_bits[UpperCheckBits-1:0]),
      .level_i (command.level),
      .ok_o    (upper_ok)
  );

  cay_route_form_check #(
      .Entries(RouteEntries),
      .Upper  (1'b0)
  ) u_route_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .check_i (check && (command.level == RouteLevel)),
      .bucket_i(staging_bits[RouteCheckBits-1:0]),
      .level_i (command.level),
      .ok_o    (route_ok)
  );

  assign form_ok = pending_route_q ? route_ok : upper_ok;

  // Compute parity of both formats, reserved bits as zero
  logic [  UpperWordBits-1:0] upper_image;
  logic [  RouteWordBits-1:0] route_image;
  logic [UpperParityBits-1:0] upper_parity;
  logic [RouteParityBits-1:0] route_parity;

  assign upper_image = UpperWordBits'(staging_bits[UpperCheckBits-1:0]);
  assign route_image = RouteWordBits'(staging_bits[RouteDataBits-1:0]);

  for (genvar g = 0; g < UpperParityBits; g++) begin : gen_upper_parity
    assign upper_parity[g] = ^upper_image[g*ParityGroupBits+:ParityGroupBits];
  end

  for (genvar g = 0; g < RouteParityBits; g++) begin : gen_route_parity
    assign route_parity[g] = ^route_image[g*ParityGroupBits+:ParityGroupBits];
  end

  // Hold the started command for its load in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= 1'b0;
      pending_table_q <= TableLevel1;
      pending_slot_q  <= '{op: SlotNone, index: '0};
      pending_check_q <= 1'b0;
      pending_route_q <= 1'b0;
      pending_vrf_q   <= '0;
      upper_parity_q  <= '0;
      route_parity_q  <= '0;
    end else begin
      pending_q <= start;
      if (start) begin
        pending_table_q <= (is_write_vrf || is_read_vrf) ? TableVrf
                                                         : cay_route_table_e'(3'(command.level));
        pending_slot_q.op <= (is_write_bucket || is_write_vrf) ? SlotWrite : SlotRead;
        pending_slot_q.index <= (is_write_vrf || is_read_vrf) ? BucketIndexWidth'(command.vrf)
                                                              : command.index;
        pending_check_q <= is_write_bucket;
        pending_route_q <= (command.level == RouteLevel);
        pending_vrf_q <= vrf_entry;
      end
      if (check) begin
        upper_parity_q <= upper_parity;
        route_parity_q <= route_parity;
      end
    end
  end

  // Load the target's slot register unless the check failed or a flush drops the command
  assign load = pending_q && !flush_i && (!pending_check_q || form_ok);

  for (genvar t = 0; t < TableCount; t++) begin : gen_load
    assign slot_load_o[t] = load && (pending_table_q == cay_route_table_e'(t));
  end

  assign slot_o = pending_slot_q;

  // Drive the staged word with parity and reserved bits, or the VRF entry. Staging stays
  // unchanged from the start to the load, because only one entry is popped per cycle.
  always_comb begin
    slot_data_o = staging_bits;
    slot_data_o[UpperCheckBits+:UpperReservedBits] = '0;
    slot_data_o[UpperDataBits+:UpperParityBits] = upper_parity_q;
    if (pending_route_q) begin
      slot_data_o[RouteDataBits+:RouteParityBits] = route_parity_q;
    end
    if (pending_table_q == TableVrf) begin
      slot_data_o[VrfEntryBits-1:0] = pending_vrf_q;
    end
  end

  // Request the slot after the load and wait for its done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_req_q    <= 1'b0;
      flight_q      <= 1'b0;
      flight_read_q <= 1'b0;
    end else begin
      slot_req_q <= load;
      if (load) begin
        flight_q      <= 1'b1;
        flight_read_q <= (pending_slot_q.op == SlotRead);
      end else if (slot_done_i) begin
        flight_q      <= 1'b0;
        flight_read_q <= 1'b0;
      end
    end
  end

  assign slot_req_o = slot_req_q;

  // Capture read data into the gated read-back register
  logic readback_clk;

  assign capture = slot_done_i && flight_read_q;

  cay_clock_gate u_readback_gate (
      .clk_i    (clk_i),
      .en_i     (capture),
      .test_en_i(test_en_i),
      .clk_o    (readback_clk)
  );

  always_ff @(posedge readback_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_q <= '0;
    end else begin
      readback_q <= read_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_done_q <= 1'b0;
    end else begin
      readback_done_q <= capture;
    end
  end

  // Select the read-back word of the window's read
  logic [StagingWords-1:0][RegWidth-1:0] readback_words;

  assign readback_words  = readback_q;
  assign readback_data_o = readback_words[readback_word_i];
  assign readback_done_o = readback_done_q;

  // Report errors one cycle after their command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errors_q <= '0;
    end else begin
      errors_q.invalid_command <= invalid;
      errors_q.range           <= out_of_range;
      errors_q.invalid_bucket  <= form_fail && !flush_i;
      errors_q.discarded       <= discard;
    end
  end

  assign errors_o = errors_q;
  assign busy_o   = slot_busy || readback_done_q || (|errors_q);

  // Clear the VRF table after reset, one entry per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q    <= 1'b1;
      clear_index_q <= '0;
      init_done_q   <= 1'b0;
    end else if (clearing_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == LastVrf) begin
        clearing_q  <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign vrf_clear_o       = clearing_q;
  assign vrf_clear_index_o = clear_index_q;
  assign init_done_o       = init_done_q;

  // Check the word layout
  `CAY_ASSERT_INIT(UpperLayout_A, UpperCheckBits <= UpperDataBits)
  `CAY_ASSERT_INIT(RouteLayout_A, RouteCheckBits == RouteDataBits)
  `CAY_ASSERT_INIT(StagingHoldsWord_A, StagingWords * RegWidth == UpperWordBits)

  // Check the command handshake
  `CAY_ASSERT_KNOWN(CmdValidKnown_A, cmd_valid_i)
  `CAY_ASSERT_KNOWN(CmdKnown_A, cmd_valid_i ? cmd_i : '0)
  `CAY_ASSERT_KNOWN(HaltFlushKnown_A, {halt_i, flush_i})
  `CAY_ASSERT(PopNeedsEntry_A, cmd_pop_o |-> cmd_valid_i)
  `CAY_ASSERT(NoCommandBeforeInit_A, cmd_valid_i |-> init_done_o)
  `CAY_ASSERT(NoPopInFlush_A, flush_i |-> !cmd_pop_o)
  `CAY_ASSERT(FlushUnderHalt_A, flush_i |-> halt_i)
  `CAY_ASSERT(HaltOnlyDiscards_A, halt |-> !data_write && !start && !invalid && !out_of_range)
  `CAY_ASSERT(HaltPopsHead_A, cmd_valid_i && halt && !flush_i |-> cmd_pop_o)
  `CAY_ASSERT(OneOutcome_A, $onehot0({discard, data_write, invalid, out_of_range, start}))
  `CAY_ASSERT(PopHasOutcome_A, pop |-> discard || data_write || invalid || out_of_range || start)

  // Check the one slot command in flight
  `CAY_ASSERT(StartWhenIdle_A, start |-> !pending_q && !flight_q)
  `CAY_ASSERT(LoadOneHot_A, $onehot0(slot_load_o))
  `CAY_ASSERT(LoadFromPending_A, |slot_load_o |-> pending_q && !flight_q)
  `CAY_ASSERT(NoLoadInFlush_A, flush_i |-> slot_load_o == '0)
  `CAY_ASSERT(NoLoadAfterFlush_A, flush_i |=> !pending_q && (slot_load_o == '0))
  `CAY_ASSERT(RequestAfterLoad_A, slot_req_o |-> $past(load) && flight_q)
  `CAY_ASSERT(RequestPulse_A, slot_req_o |=> !slot_req_o)
  `CAY_ASSERT(DoneInFlight_A, slot_done_i |-> flight_q && !slot_req_o)
  `CAY_ASSERT(OneLoadPerDone_A, flight_q |-> !load)
  `CAY_ASSERT(PendingOneCycle_A, pending_q |=> !pending_q)
  `CAY_ASSERT(StagingStableToLoad_A, pending_q |-> $stable(staging_q))
  `CAY_ASSERT(FlushClearsStaging_A, flush_i |=> staging_q == '0)
  `CAY_ASSERT(ParityFromCheck_A, load && pending_check_q |-> form_ok)
  `CAY_ASSERT(CheckWithStart_A, start && is_write_bucket |-> check)
  `CAY_ASSERT(CheckHeldWhilePending_A, pending_q |-> !check)
  `CAY_ASSERT(VrfSlotHasParity_A,
              |slot_load_o && (pending_table_q == TableVrf) |-> !(^slot_data_o[VrfEntryBits-1:0]))

  // Check the read-back capture and the VRF clear
  `CAY_ASSERT(ReadbackAfterCapture_A, readback_done_o |-> $past(capture))
  `CAY_ASSERT(ReadbackCaptured_A, capture |=> readback_q == $past(read_data_i))
  `CAY_ASSERT(ReadbackHeld_A, !capture && !test_en_i |=> $stable(readback_q))
  `CAY_ASSERT(ClearBeforeInit_A, vrf_clear_o |-> !init_done_o)
  `CAY_ASSERT(InitStays_A, init_done_o |=> init_done_o)
  `CAY_ASSERT(NoSlotBeforeInit_A, !init_done_o |-> !pending_q && !flight_q)
  `CAY_ASSERT_KNOWN(ControlKnown_A, {cmd_pop_o, slot_req_o, slot_load_o, errors_o, busy_o,
                                     init_done_o, readback_done_o, vrf_clear_o})

  `CAY_COVER(DataInFlight_C, data_write && flight_q)
  `CAY_COVER(DataBehindCheck_C, data_write && pending_q && pending_check_q)
  `CAY_COVER(DiscardInFlight_C, discard && flight_q)
  `CAY_COVER(FormFailDiscards_C, form_fail && pop)
  `CAY_COVER(FlushDropsPending_C, flush_i && pending_q)
  `CAY_COVER(SlotBackToBack_C, slot_done_i ##2 start)

endmodule
