// Update engine and epoch controller

`include "cay_assert.svh"

module cay_update_engine
  import cay_acl_pkg::*;
#(
    parameter bit          SrcTrieEn   = 1'b1,
    parameter bit          PortRangeEn = 1'b1,
    parameter bit          CountersEn  = 1'b1,
    parameter int unsigned TrieWords   = StageWords,
    parameter int unsigned TrieResults = ResultEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // Command FIFO, first-word fall-through
    input  logic           cmd_valid_i,
    output logic           cmd_ready_o,
    input  cay_cmd_entry_t cmd_i,
    input  logic           halt_i,
    input  logic           flush_i,

    // Update slots
    output logic                             slot_req_o,
    input  logic                             slot_grant_i,
    output logic                             slot_load_o,
    output cay_slot_ctl_t                    slot_ctl_o,
    output logic          [SlotDataBits-1:0] slot_data_o,

    // Epoch and drain
    output logic epoch_o,
    output logic retire_o,
    input  logic accept_i,
    input  logic accept_epoch_i,
    input  logic result_fire_i,
    input  logic result_epoch_i,

    // Read-back return
    input logic rd_valid_i,

    // Status
    output logic err_invalid_o,
    output logic err_range_o,
    output logic err_discarded_o,
    output logic busy_o,
    output logic drain_pending_o
);

  localparam int unsigned InFlightWidth = $clog2(ResultQueueDepth + Latency + 4) + 1;
  localparam int unsigned HoldWidth = $clog2(SlotHoldCycles);
  localparam logic [HoldWidth-1:0] HoldLast = HoldWidth'(SlotHoldCycles - 1);
  localparam int unsigned TrieWordBits = StageAddrWidth;
  localparam int unsigned TrieStageLsb = TrieWordBits;
  localparam int unsigned TrieStageMsb = TrieStageLsb + StageIndexWidth - 1;

  typedef logic [InFlightWidth-1:0] in_flight_t;

  // Declare registers
  logic         [ StagingWords-1:0][RegWidth-1:0] staging_q;
  cay_slot_op_e                                   op_d;
  cay_slot_op_e                                   op_q;
  logic                                           slot_req_q;
  logic                                           granted_q;
  logic         [    HoldWidth-1:0]               hold_count_q;
  logic                                           epoch_q;
  logic                                           drain_q;
  logic                                           retire_q;
  in_flight_t   [              1:0]               in_flight_q;
  logic                                           read_pending_q;
  logic                                           err_invalid_q;
  logic                                           err_range_q;
  logic                                           err_discarded_q;

  // Decode the command
  cay_cmd_reg_t                                   command;
  cay_table_e                                     table_code;
  logic         [CmdIndexWidth-1:0]               index;
  logic                                           is_write;
  logic                                           is_read;
  logic                                           is_flip;
  logic                                           table_known;
  logic                                           table_present;
  logic                                           command_invalid;
  logic                                           index_bad;

  assign command    = cay_cmd_reg_t'(cmd_i.payload);
  assign table_code = cay_table_e'(command.table_id);
  assign index      = command.index;
  assign is_write   = (command.opcode == OpWrite);
  assign is_read    = (command.opcode == OpRead);
  assign is_flip    = (command.opcode == OpFlip);

  // Ignore reserved command bits
  logic unused_reserved;
  assign unused_reserved = ^command.reserved;

  // Check the table against the build
  always_comb begin
    table_known   = 1'b1;
    table_present = 1'b1;
    unique case (table_code)
      TableClass, TableDefaultMask, TableDefaultAction, TableDstRoot, TableDstTrie,
      TableDstResult, TableRule, TableRuleValid, TableAction:
      table_present = 1'b1;
      TableSrcRoot, TableSrcTrie, TableSrcResult: table_present = SrcTrieEn;
      TableSrcRange, TableDstRange: table_present = PortRangeEn;
      TableCounter: table_present = CountersEn;
      default: table_known = 1'b0;
    endcase
  end

  // Reject opcode, table and clear combinations
  always_comb begin
    command_invalid = 1'b0;
    if (!(is_write || is_read || is_flip)) begin
      command_invalid = 1'b1;
    end else if (!is_flip) begin
      if (!table_known || !table_present) command_invalid = 1'b1;
      if (is_read && (table_code == TableRule)) command_invalid = 1'b1;
      if (is_write && (table_code == TableCounter)) command_invalid = 1'b1;
    end
    if (command.clear && !(is_read && (table_code == TableCounter))) begin
      command_invalid = 1'b1;
    end
  end

  // Check the index against the table size
  always_comb begin
    index_bad = 1'b0;
    unique case (table_code)
      TableClass: index_bad = (32'(index) >= ClassCount);
      TableSrcRange, TableDstRange: index_bad = (32'(index) >= RangeCount);
      TableDefaultMask, TableDefaultAction, TableSrcRoot, TableDstRoot: index_bad = (index != '0);
      TableSrcTrie, TableDstTrie: begin
        index_bad = (index[CmdIndexWidth-1:TrieStageMsb+1] != '0)
                  || (index[TrieStageMsb:TrieStageLsb] == '0)
                  || (32'(index[TrieWordBits-1:0]) >= TrieWords);
      end
      TableSrcResult, TableDstResult: index_bad = (32'(index) >= TrieResults);
      TableRule, TableRuleValid, TableAction, TableCounter: index_bad = (32'(index) >= RuleCount);
      default: ;
    endcase
  end

  // Decide the pop
  logic halt;
  logic slot_held;
  logic pop;
  logic pop_data;
  logic pop_command;
  logic discard;
  logic command_ok;
  logic start_write;
  logic start_read;
  logic start_flip;
  logic load_bus;
  logic release_slot;
  logic drained;

  // Errors of the last cycle count as a halt too, because the status bit that raises halt_i
  // is registered in the window and the next entry can be at the head already.
  assign halt = halt_i || err_invalid_q || err_range_q || err_discarded_q;
  assign slot_held = (op_q != SlotIdle);

  // Keep the head entry in the FIFO during a flush and while the drain runs
  assign cmd_ready_o = cmd_valid_i && !flush_i && !drain_q
                     && (halt || (cmd_i.kind == EntryData) || !slot_held);

  assign pop = cmd_valid_i && cmd_ready_o;
  assign discard = pop && halt;
  assign pop_data = pop && !halt && (cmd_i.kind == EntryData);
  assign pop_command = pop && !halt && (cmd_i.kind == EntryCommand);
  assign command_ok = !command_invalid && (is_flip || !index_bad);
  assign start_write = pop_command && command_ok && is_write;
  assign start_read = pop_command && command_ok && is_read;
  assign start_flip = pop_command && command_ok && is_flip;

  // Load the slot registers on every command popped while no slot is held, so that the command
  // checks stay off their gate enables. The op field stays idle unless a slot starts.
  assign load_bus = pop && (cmd_i.kind == EntryCommand) && !slot_held;
  assign release_slot = granted_q && (hold_count_q == HoldLast);

  // Stage DATA words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= '0;
    end else if (flush_i) begin
      staging_q <= '0;
    end else if (pop_data && (32'(cmd_i.word) < StagingWords)) begin
      staging_q[cmd_i.word] <= cmd_i.payload;
    end
  end

  // Choose the next slot operation
  always_comb begin
    op_d = op_q;
    if (release_slot) begin
      op_d = SlotIdle;
    end
    if (load_bus) begin
      op_d = start_write ? SlotWrite : (start_read ? SlotRead : SlotIdle);
    end
  end

  // Hold the slot from the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q         <= SlotIdle;
      slot_req_q   <= 1'b0;
      granted_q    <= 1'b0;
      hold_count_q <= '0;
    end else begin
      op_q       <= op_d;
      slot_req_q <= start_write || start_read;
      if (slot_grant_i) begin
        granted_q    <= 1'b1;
        hold_count_q <= HoldWidth'(1);
      end else if (release_slot) begin
        granted_q    <= 1'b0;
        hold_count_q <= '0;
      end else if (granted_q) begin
        hold_count_q <= hold_count_q + 1'b1;
      end
    end
  end

  // Drive the slot registers of the table groups
  logic [StagingBits-1:0] staging_bits;

  assign staging_bits        = staging_q;
  assign slot_load_o         = load_bus;
  assign slot_ctl_o.op       = op_d;
  assign slot_ctl_o.table_id = table_code;
  assign slot_ctl_o.clear    = command.clear;
  assign slot_ctl_o.epoch    = !epoch_q;
  assign slot_ctl_o.index    = index;
  assign slot_data_o         = staging_bits[SlotDataBits-1:0];

  // Ignore the tail of the last staging word, which no table image reaches
  logic unused_staging_tail;
  assign unused_staging_tail = ^staging_bits[StagingBits-1:SlotDataBits];

  // Count keys in flight per epoch
  for (genvar e = 0; e < 2; e++) begin : gen_in_flight
    logic count_up;
    logic count_down;

    assign count_up   = accept_i && (accept_epoch_i == 1'(e));
    assign count_down = result_fire_i && (result_epoch_i == 1'(e));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_flight_q[e] <= '0;
      end else if (count_up && !count_down) begin
        in_flight_q[e] <= in_flight_q[e] + 1'b1;
      end else if (count_down && !count_up) begin
        in_flight_q[e] <= in_flight_q[e] - 1'b1;
      end
    end
  end

  assign drained = drain_q && (in_flight_q[!epoch_q] == '0);

  // Flip, drain and retire
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q  <= 1'b0;
      drain_q  <= 1'b0;
      retire_q <= 1'b0;
    end else begin
      retire_q <= drained;
      if (start_flip) begin
        epoch_q <= !epoch_q;
        drain_q <= 1'b1;
      end else if (drained) begin
        drain_q <= 1'b0;
      end
    end
  end

  // Wait for the read-back return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else if (start_read) begin
      read_pending_q <= 1'b1;
    end else if (rd_valid_i) begin
      read_pending_q <= 1'b0;
    end
  end

  // Report errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_invalid_q   <= 1'b0;
      err_range_q     <= 1'b0;
      err_discarded_q <= 1'b0;
    end else begin
      err_invalid_q   <= pop_command && command_invalid;
      err_range_q     <= pop_command && !command_invalid && !is_flip && index_bad;
      err_discarded_q <= discard;
    end
  end

  // Drive outputs
  assign slot_req_o      = slot_req_q;
  assign epoch_o         = epoch_q;
  assign retire_o        = retire_q;
  assign err_invalid_o   = err_invalid_q;
  assign err_range_o     = err_range_q;
  assign err_discarded_o = err_discarded_q;
  assign busy_o          = slot_held || drain_q || retire_q || read_pending_q;
  assign drain_pending_o = drain_q;

  // Check the command handshake
  `CAY_ASSERT_KNOWN(CmdValidKnown_A, cmd_valid_i)
  `CAY_ASSERT_KNOWN(CmdKnown_A, cmd_valid_i ? cmd_i : '0)
  `CAY_ASSERT(ReadyNeedsValid_A, cmd_ready_o |-> cmd_valid_i)
  `CAY_ASSERT(NoPopInDrain_A, drain_q |-> !cmd_ready_o)
  `CAY_ASSERT(DataWordInRange_A,
              pop && (cmd_i.kind == EntryData) |-> 32'(cmd_i.word) < StagingWords)
  `CAY_ASSERT(OneStart_A, $onehot0({start_write, start_read, start_flip}))

  // Check slot request, grant and hold
  `CAY_ASSERT(RequestWhenIdle_A, slot_req_o |-> $past(!slot_held) && slot_held && !granted_q)
  `CAY_ASSERT(RequestPulse_A, slot_req_o |=> !slot_req_o)
  `CAY_ASSERT(GrantFollowsRequest_A, slot_req_o |=> slot_grant_i)
  `CAY_ASSERT(GrantOnlyAfterRequest_A, slot_grant_i |-> $past(slot_req_o))
  `CAY_ASSERT(NoLoadWhileHeld_A, slot_held |-> !slot_load_o)
  `CAY_ASSERT(StartWithLoad_A, !slot_held && (slot_ctl_o.op != SlotIdle) |-> slot_load_o)
  `CAY_ASSERT(HoldLength_A, slot_grant_i |-> slot_held [* SlotHoldCycles] ##1 !slot_held)
  `CAY_ASSERT(RequestsSpaced_A, slot_req_o |=> !slot_req_o [* SlotHoldCycles + 1])
  `CAY_ASSERT(RequestCarriesOp_A, slot_req_o |-> (op_q == SlotWrite) || (op_q == SlotRead))
  `CAY_ASSERT(EpochNext_A, slot_load_o |-> slot_ctl_o.epoch == !epoch_q)
  `CAY_ASSERT(EpochHeld_A, slot_held |-> $stable(epoch_q))
  `CAY_ASSERT(OpAgrees_A, $past(rst_ni) |-> op_q == $past(slot_ctl_o.op))
  `CAY_ASSERT_INIT(StagingHoldsSlot_A, SlotDataBits < StagingBits)

  // Check flip, drain and retire
  `CAY_ASSERT(FlipWhenIdle_A, start_flip |-> !slot_held && !drain_q)
  `CAY_ASSERT(InFlightNoUnderflow_A, result_fire_i |-> in_flight_q[result_epoch_i] != '0)
  `CAY_ASSERT(InFlightNoOverflow_A, accept_i |-> in_flight_q[accept_epoch_i] != '1)
  `CAY_ASSERT(RetireAfterDrain_A, retire_o |-> $past(drain_q) && (in_flight_q[!epoch_q] == '0))
  `CAY_ASSERT(AcceptEpochCurrent_A, accept_i |-> accept_epoch_i == epoch_q)
  `CAY_ASSERT(RetirePulse_A, retire_o |=> !retire_o)

  // Check read-back returns
  `CAY_ASSERT(ReadReturnExpected_A, rd_valid_i |-> read_pending_q)
  `CAY_ASSERT_KNOWN(ControlKnown_A, {slot_req_o, slot_load_o, epoch_o, retire_o, busy_o,
                                     err_invalid_o, err_range_o, err_discarded_o})

  `CAY_COVER(FlipBehindSlot_C, pop_command && is_flip && $past(slot_held))
  `CAY_COVER(DataWhileHeld_C, pop_data && slot_held)
  `CAY_COVER(DiscardWhileHeld_C, discard && slot_held)

endmodule
