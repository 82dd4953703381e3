// Route update engine proof properties

module cay_route_engine_props
  import cay_route_pkg::*;
#(
    parameter int unsigned DoneBound   = 4,
    parameter int unsigned PopBound    = DoneBound + 2,
    parameter int unsigned CheckedWord = 5
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              cmd_valid_i,
    input cay_route_fifo_entry_t                             cmd_i,
    input logic                                              halt_i,
    input logic                                              flush_i,
    input logic                                              slot_done_i,
    input logic                  [StagingWordIndexWidth-1:0] readback_word_i
);

  localparam int unsigned DoneWidth = $clog2(DoneBound + 2);
  localparam int unsigned PopWidth = $clog2(PopBound + 2);

  logic                                      cmd_pop;
  cay_route_cmd_errors_t                     errors;
  logic                                      busy;
  logic                                      init_done;
  logic                                      readback_done;
  logic                  [     RegWidth-1:0] readback_data;
  logic                                      slot_req;
  logic                  [   TableCount-1:0] slot_load;
  cay_route_slot_t                           slot;
  logic                  [UpperWordBits-1:0] slot_data;
  logic                                      vrf_clear;
  logic                  [     VrfWidth-1:0] vrf_clear_index;

  cay_route_engine u_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (1'b0),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .cmd_pop_o        (cmd_pop),
      .halt_i           (halt_i),
      .flush_i          (flush_i),
      .errors_o         (errors),
      .busy_o           (busy),
      .init_done_o      (init_done),
      .readback_done_o  (readback_done),
      .readback_word_i  (readback_word_i),
      .readback_data_o  (readback_data),
      .slot_req_o       (slot_req),
      .slot_load_o      (slot_load),
      .slot_o           (slot),
      .slot_data_o      (slot_data),
      .slot_done_i      (slot_done_i),
      .read_data_i      ('0),
      .vrf_clear_o      (vrf_clear),
      .vrf_clear_index_o(vrf_clear_index)
  );

  // Decode the head as the command table gives it
  cay_route_cmd_t   command;
  logic             write_bucket;
  logic             vrf_command;
  logic             known;
  logic             range_bad;
  logic             slot_command;
  cay_route_table_e target;
  cay_route_slot_t  expected_slot;

  assign command = cay_route_cmd_t'(cmd_i.value);
  assign write_bucket = (command.opcode == OpWriteBucket);
  assign vrf_command = (command.opcode == OpWriteVrf) || (command.opcode == OpReadVrf);
  assign known = (command.opcode == OpWriteBucket) || (command.opcode == OpWriteVrf)
              || (command.opcode == OpReadBucket) || (command.opcode == OpReadVrf);
  assign range_bad = ((command.opcode == OpWriteBucket) || (command.opcode == OpReadBucket)
                  || ((command.opcode == OpWriteVrf) && command.valid))
                  && (32'(command.index) >= level_buckets(
      command.level
  ));
  assign target = vrf_command ? TableVrf : cay_route_table_e'({1'b0, command.level});
  assign expected_slot.op = ((command.opcode == OpWriteBucket) || (command.opcode == OpWriteVrf))
                          ? SlotWrite : SlotRead;
  assign expected_slot.index = vrf_command ? BucketIndexWidth'(command.vrf) : command.index;

  // Note the engine's own error of the last cycle, which halts it as STATUS will
  logic load;
  logic error_seen;
  logic popped;

  assign load       = (slot_load != '0);
  assign error_seen = halt_i || (errors != '0);
  assign popped     = cmd_valid_i && cmd_pop;

  // Remember the entry popped and its decode for the cycles after
  logic                  pop_q;
  logic                  error_seen_q;
  logic                  data_q;
  logic                  known_q;
  logic                  range_bad_q;
  logic                  write_bucket_q;
  cay_route_fifo_entry_t entry_q;
  cay_route_table_e      target_q;
  cay_route_slot_t       expected_slot_q;
  logic                  load_q;
  logic                  flush_q;
  logic                  form_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q           <= 1'b0;
      error_seen_q    <= 1'b0;
      data_q          <= 1'b0;
      known_q         <= 1'b0;
      range_bad_q     <= 1'b0;
      write_bucket_q  <= 1'b0;
      entry_q         <= '0;
      target_q        <= TableLevel1;
      expected_slot_q <= '0;
      load_q          <= 1'b0;
      flush_q         <= 1'b0;
    end else begin
      pop_q           <= popped;
      error_seen_q    <= error_seen;
      data_q          <= cmd_i.is_data;
      known_q         <= known;
      range_bad_q     <= range_bad;
      write_bucket_q  <= write_bucket;
      entry_q         <= cmd_i;
      target_q        <= target;
      expected_slot_q <= expected_slot;
      load_q          <= load;
      flush_q         <= flush_i;
    end
  end

  // Sort the last pop by the outcome that the command table gives it. A form failure found in the
  // pop cycle shows as the invalid bucket error now and discards the entry too.
  logic discard_due;
  logic stage_due;
  logic invalid_due;
  logic range_due;
  logic start_due;

  assign discard_due = pop_q && (error_seen_q || errors.invalid_bucket);
  assign stage_due   = pop_q && !discard_due && data_q;
  assign invalid_due = pop_q && !discard_due && !data_q && !known_q;
  assign range_due   = pop_q && !discard_due && !data_q && known_q && range_bad_q;
  assign start_due   = pop_q && !discard_due && !data_q && known_q && !range_bad_q;

  // Follow a WRITE_BUCKET that neither loaded nor met a flush, so its form failed
  logic form_fails_now;

  assign form_fails_now = start_due && write_bucket_q && !load && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_pending_q <= 1'b0;
    end else begin
      form_pending_q <= form_fails_now;
    end
  end

  // Count slots in flight from load to done, and requests not yet answered
  logic flight_q;
  logic requested_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q    <= 1'b0;
      requested_q <= 1'b0;
    end else begin
      if (load) begin
        flight_q <= 1'b1;
      end else if (slot_done_i) begin
        flight_q <= 1'b0;
      end
      if (slot_req) begin
        requested_q <= 1'b1;
      end else if (slot_done_i) begin
        requested_q <= 1'b0;
      end
    end
  end

  // Count cycles that a request waits for its done, and that the head waits for its pop
  logic                 done_waiting;
  logic [DoneWidth-1:0] done_wait;
  logic                 head_waiting;
  logic [ PopWidth-1:0] head_wait;

  assign done_waiting = requested_q && !slot_done_i;
  assign head_waiting = cmd_valid_i && !cmd_pop && !flush_i;

  cay_formal_streak #(
      .Width(DoneWidth)
  ) u_done_wait (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(done_waiting),
      .cycles_o(done_wait)
  );

  cay_formal_streak #(
      .Width(PopWidth)
  ) u_head_wait (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(head_waiting),
      .cycles_o(head_wait)
  );

  // Decide a slot command that the engine must hold back while a slot is busy. A form failure in
  // this cycle halts the engine, so the head is then discarded instead.
  logic slot_command_due;

  assign slot_command_due = !cmd_i.is_data && known && !range_bad && !error_seen && !form_fails_now;

  // Name the single error of an invalid or out of range command, and find the checked word
  localparam cay_route_cmd_errors_t InvalidOnly = '{
      discarded: 1'b0,
      invalid_bucket: 1'b0,
      range: 1'b0,
      invalid_command: 1'b1
  };
  localparam cay_route_cmd_errors_t RangeOnly = '{
      discarded: 1'b0,
      invalid_bucket: 1'b0,
      range: 1'b1,
      invalid_command: 1'b0
  };

  logic staged;

  assign staged = (entry_q.word != StagingWordIndexWidth'(CheckedWord))
               || (u_engine.staging_q[CheckedWord] == entry_q.value);

  `include "cay_formal_reset.svh"

  // Answer a request only, at the earliest one cycle after it and at the latest DoneBound cycles
  // after it
  DoneAfterRequest_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !slot_done_i || requested_q);
  DoneInTime_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (done_wait < DoneWidth'(DoneBound - 1)) || slot_done_i);

  // Write each property once, as one expression that Yosys can read without SVA implications
  `define CAY_ROUTE_ENGINE_PROPERTY(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  // Check the pop
  `CAY_ROUTE_ENGINE_PROPERTY(PopNeedsEntry_P, !cmd_pop || cmd_valid_i)
  `CAY_ROUTE_ENGINE_PROPERTY(NoPopInFlush_P, !(cmd_pop && flush_i))
  `CAY_ROUTE_ENGINE_PROPERTY(SlotCommandWaits_P,
                             !(popped && slot_command_due && (flight_q || start_due)))

  // Check that every entry popped has exactly its one outcome
  `CAY_ROUTE_ENGINE_PROPERTY(
      DiscardCounted_P,
      !discard_due || (errors.discarded && !errors.invalid_command && !errors.range && !load))
  `CAY_ROUTE_ENGINE_PROPERTY(DataStaged_P, !stage_due || ((errors == '0) && !load && staged))
  `CAY_ROUTE_ENGINE_PROPERTY(InvalidCounted_P, !invalid_due || ((errors == InvalidOnly) && !load))
  `CAY_ROUTE_ENGINE_PROPERTY(RangeCounted_P, !range_due || ((errors == RangeOnly) && !load))
  `CAY_ROUTE_ENGINE_PROPERTY(StartLoadsOrFails_P,
                             !start_due || ((errors == '0) && (load || flush_i || write_bucket_q)))
  `CAY_ROUTE_ENGINE_PROPERTY(FormFailCounted_P, errors.invalid_bucket == form_pending_q)
  `CAY_ROUTE_ENGINE_PROPERTY(
      ErrorsFromPops_P, !(errors.discarded || errors.invalid_command || errors.range) || pop_q)

  // Check the load and its request
  `CAY_ROUTE_ENGINE_PROPERTY(LoadFromStart_P, !load || (start_due && !flush_i))
  `CAY_ROUTE_ENGINE_PROPERTY(LoadOneTarget_P, slot_load == (TableCount'(load) << target_q))
  `CAY_ROUTE_ENGINE_PROPERTY(LoadCarriesCommand_P, !load || (slot == expected_slot_q))
  `CAY_ROUTE_ENGINE_PROPERTY(OneInFlight_P, !(load && flight_q))
  `CAY_ROUTE_ENGINE_PROPERTY(RequestAfterLoad_P, slot_req == load_q)

  // Check progress of the head
  `CAY_ROUTE_ENGINE_PROPERTY(HeadPoppedInTime_P, head_wait <= PopWidth'(PopBound))

  `undef CAY_ROUTE_ENGINE_PROPERTY

endmodule
