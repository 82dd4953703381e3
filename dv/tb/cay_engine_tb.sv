// Update engine testbench

module cay_engine_tb
  import cay_acl_pkg::*;
#(
    parameter bit          SrcTrieEn   = 1'b1,
    parameter bit          PortRangeEn = 1'b1,
    parameter bit          CountersEn  = 1'b1,
    parameter int unsigned TrieWords   = StageWords,
    parameter int unsigned TrieResults = ResultEntries
);

  localparam longint unsigned TimeoutCycles = 3_000_000;
  localparam int unsigned RetireBound = 3;
  localparam int unsigned TableCodes = 32;

  typedef enum int {
    VerdictOk,
    VerdictInvalid,
    VerdictRange
  } verdict_e;

  typedef struct {
    logic            epoch;
    longint unsigned cycle;
  } key_t;

  // Generate clock and reset
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint unsigned cycle = 0;
  int unsigned     errors = 0;
  string           phase = "reset";

  always #5 clk = ~clk;

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR (%s): %s", cycle, phase, message);
  endtask

  // Slot as a table group holds it
  typedef struct packed {
    cay_slot_op_e             op;
    cay_table_e               table_id;
    logic                     clear;
    logic                     epoch;
    logic [CmdIndexWidth-1:0] index;
    logic [SlotDataBits-1:0]  data;
  } slot_bus_t;

  // Connect the engine
  logic                              cmd_valid;
  logic                              cmd_ready;
  cay_cmd_entry_t                    cmd;
  logic                              halt;
  logic                              flush;
  logic                              slot_req;
  logic                              slot_grant;
  logic                              slot_load;
  cay_slot_ctl_t                     slot_ctl;
  logic           [SlotDataBits-1:0] slot_data;
  cay_slot_ctl_t                     slot_q;
  logic           [SlotDataBits-1:0] slot_data_q;
  slot_bus_t                         slot_bus;
  logic                              epoch;
  logic                              retire;
  logic                              accept;
  logic                              accept_epoch;
  logic                              result_fire;
  logic                              result_epoch;
  logic                              rd_valid;
  logic           [    ReadBits-1:0] rd_data;
  logic           [    ReadBits-1:0] readback;
  logic                              readback_set;
  logic                              err_invalid;
  logic                              err_range;
  logic                              err_discarded;
  logic                              busy;
  logic                              drain_pending;

  cay_update_engine #(
      .SrcTrieEn  (SrcTrieEn),
      .PortRangeEn(PortRangeEn),
      .CountersEn (CountersEn),
      .TrieWords  (TrieWords),
      .TrieResults(TrieResults)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .halt_i         (halt),
      .flush_i        (flush),
      .slot_req_o     (slot_req),
      .slot_grant_i   (slot_grant),
      .slot_load_o    (slot_load),
      .slot_ctl_o     (slot_ctl),
      .slot_data_o    (slot_data),
      .epoch_o        (epoch),
      .retire_o       (retire),
      .accept_i       (accept),
      .accept_epoch_i (accept_epoch),
      .result_fire_i  (result_fire),
      .result_epoch_i (result_epoch),
      .rd_valid_i     (rd_valid),
      .err_invalid_o  (err_invalid),
      .err_range_o    (err_range),
      .err_discarded_o(err_discarded),
      .busy_o         (busy),
      .drain_pending_o(drain_pending)
  );

  // Hold the slot in one slot register, as every table group does
  cay_slot_reg #(
      .DataBits(SlotDataBits)
  ) u_slot (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .test_en_i(1'b0),
      .load_i   (slot_load),
      .ctl_i    (slot_ctl),
      .data_i   (slot_data),
      .ctl_o    (slot_q),
      .data_o   (slot_data_q)
  );

  always_comb begin
    slot_bus.op       = slot_q.op;
    slot_bus.table_id = slot_q.table_id;
    slot_bus.clear    = slot_q.clear;
    slot_bus.epoch    = slot_q.epoch;
    slot_bus.index    = slot_q.index;
    slot_bus.data     = slot_data_q;
  end

  // Capture read-back returns in the register window. Its command FIFO is drained here and
  // feeds nothing, because the engine takes its commands from the FIFO model below.
  localparam logic [11:0] AddrEngine = 12'h00C;
  localparam logic [11:0] AddrCmd = 12'h01C;
  localparam logic [11:0] AddrReadback = 12'h200;
  localparam int unsigned ReadbackValidBit = 4;

  logic                          awvalid;
  logic                          awready;
  logic           [        11:0] awaddr;
  logic                          wvalid;
  logic                          wready;
  logic           [        31:0] wdata;
  logic                          bvalid;
  logic           [         1:0] bresp;
  logic                          arvalid;
  logic                          arready;
  logic           [        11:0] araddr;
  logic                          rvalid;
  logic           [        31:0] rdata;
  logic           [         1:0] rresp;
  logic                          window_cmd_valid;
  cay_cmd_entry_t                window_cmd;
  logic                          window_rd_valid;
  logic           [ReadBits-1:0] window_rd_data;
  logic                          window_halt;
  logic                          window_flush;
  logic                          irq;

  cay_reg_window #(
      .SrcTrieEn  (SrcTrieEn),
      .PortRangeEn(PortRangeEn),
      .CountersEn (CountersEn)
  ) u_window (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awprot_i (3'b000),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (4'hF),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_araddr_i (araddr),
      .s_axi_arprot_i (3'b000),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (1'b1),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .cmd_valid_o    (window_cmd_valid),
      .cmd_ready_i    (window_cmd_valid),
      .cmd_o          (window_cmd),
      .halt_o         (window_halt),
      .flush_o        (window_flush),
      .epoch_i        (1'b0),
      .engine_busy_i  (1'b0),
      .drain_pending_i(1'b0),
      .init_done_i    (1'b1),
      .err_invalid_i  (1'b0),
      .err_range_i    (1'b0),
      .err_discarded_i(1'b0),
      .epoch_fault_i  (1'b0),
      .lookup_i       (1'b0),
      .lookup_banks_i ('0),
      .rd_valid_i     (window_rd_valid),
      .rd_data_i      (window_rd_data),
      .irq_o          (irq)
  );

  // Return data for each READ that the window pops, in order, 3 to 9 cycles after the pop of the
  // first READ waiting. The engine here takes its commands from the host queue, so the window's
  // READs get returns of their own.
  typedef struct {
    int unsigned         wait_cycles;
    logic [ReadBits-1:0] data;
  } window_return_t;

  window_return_t window_returns[$];

  // Draw random return data, one word at a time
  function automatic logic [ReadBits-1:0] random_return();
    logic [StagingBits-1:0] noise;
    for (int w = 0; w < StagingWords; w++) noise[32*w+:32] = $urandom;
    return ReadBits'(noise);
  endfunction

  always @(posedge clk) begin
    window_return_t entry;

    window_rd_valid <= 1'b0;
    if (!rst_n) begin
      window_returns.delete();
      window_rd_data <= '0;
    end else begin
      if (window_returns.size() != 0) begin
        window_returns[0].wait_cycles--;
        if (window_returns[0].wait_cycles == 0) begin
          entry = window_returns.pop_front();
          window_rd_valid <= 1'b1;
          window_rd_data  <= entry.data;
        end
      end
      if (window_cmd_valid && (window_cmd.kind == EntryCommand)
          && (window_cmd.payload[2:0] == OpRead)) begin
        entry.wait_cycles = $urandom_range(8, 2);
        entry.data        = random_return();
        window_returns.push_back(entry);
      end
    end
  end

  // Keep the last return of the engine's own READs
  logic [ReadBits-1:0] returned;

  always @(posedge clk) begin
    if (!rst_n) returned <= '0;
    else if (rd_valid) returned <= rd_data;
  end

  assign readback     = u_window.readback_q;
  assign readback_set = u_window.readback_set_q;

  // Stamp each key with the epoch of its accept cycle, as the front end does
  assign accept_epoch = epoch;

  // Classify commands from the register map rules

  function automatic bit table_in_build(int unsigned table_code);
    if (table_code > 14) return 1'b0;
    if (!SrcTrieEn && (table_code inside {5, 7, 9})) return 1'b0;
    if (!PortRangeEn && (table_code inside {2, 3})) return 1'b0;
    if (!CountersEn && (table_code == 14)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit double_buffered(int unsigned table_code);
    return table_code inside {0, 1, 2, 3, 4, 5, 6};
  endfunction

  function automatic bit index_fits(int unsigned table_code, int unsigned index);
    case (table_code)
      0: return index < 16;
      1, 4, 5, 6: return index == 0;
      2, 3: return index < 8;
      7, 8: return (index >> 14) == 0 && ((index >> 10) & 15) != 0 && (index & 1023) < TrieWords;
      9, 10: return index < TrieResults;
      11, 12, 13, 14: return index < 2048;
      default: return 1'b0;
    endcase
  endfunction

  function automatic verdict_e verdict(logic [31:0] payload);
    int unsigned opcode = payload[2:0];
    bit          clear = payload[3];
    int unsigned table_code = payload[8:4];
    int unsigned index = payload[31:16];
    if (!(opcode inside {1, 2, 3})) return VerdictInvalid;
    if (clear && !(opcode == 2 && table_code == 14)) return VerdictInvalid;
    if (opcode == 3) return VerdictOk;
    if (!table_in_build(table_code)) return VerdictInvalid;
    if (opcode == 2 && table_code == 11) return VerdictInvalid;
    if (opcode == 1 && table_code == 14) return VerdictInvalid;
    if (!index_fits(table_code, index)) return VerdictRange;
    return VerdictOk;
  endfunction

  // Place each table's read point and read-back latency
  function automatic int unsigned read_point(slot_bus_t bus);
    case (bus.table_id)
      TableClass, TableDefaultMask: return 1;
      TableSrcRoot, TableDstRoot: return AtTrie;
      TableSrcTrie, TableDstTrie: return AtTrie + 2 * int'(bus.index[13:10]);
      TableSrcRange, TableDstRange, TableSrcResult, TableDstResult: return AtRange;
      TableRule, TableRuleValid: return AtAssembly;
      default: return AtAction;
    endcase
  endfunction

  function automatic int unsigned return_latency(slot_bus_t bus);
    case (bus.table_id)
      TableSrcTrie, TableDstTrie, TableSrcResult, TableDstResult, TableAction: return 2;
      TableCounter: return 3;
      default: return 1;
    endcase
  endfunction

  function automatic cay_cmd_entry_t data_entry(int unsigned word, logic [31:0] value);
    cay_cmd_entry_t entry;
    entry.kind    = EntryData;
    entry.word    = StagingWordIndexWidth'(word);
    entry.payload = value;
    return entry;
  endfunction

  function automatic cay_cmd_entry_t command_entry(int unsigned opcode, int unsigned table_code,
                                                   int unsigned index, bit clear);
    cay_cmd_entry_t entry;
    entry.kind    = EntryCommand;
    entry.word    = '0;
    entry.payload = {16'(index), 7'd0, 5'(table_code), clear, 3'(opcode)};
    return entry;
  endfunction

  // Model the FIFO, status, pipeline and sink

  // Hold host writes
  cay_cmd_entry_t                           host_q                [$];
  cay_cmd_entry_t                           fifo_q                [$];
  bit                                       drop_when_full = 1'b0;
  bit                                       clear_request = 1'b0;
  logic            [ StatusWidth-1:0]       clear_request_mask;
  logic            [ StatusWidth-1:0]       clear_mask;
  int unsigned                              fifo_peak = 0;

  // Track the predicted engine state
  logic            [StagingWords-1:0][31:0] staging;
  logic                                     model_epoch;
  bit                                       error_latched;
  logic            [ StatusWidth-1:0]       status;
  slot_bus_t                                expected_slots        [$];
  bit                                       expect_req;
  logic            [             2:0]       expect_errors;
  bit                                       slot_held;
  bit                                       marker_active;
  int unsigned                              marker_age;
  slot_bus_t                                marker_bus;
  bit                                       read_pending;
  bit                                       expect_readback;
  logic            [    ReadBits-1:0]       expected_readback;
  bit                                       drain_expected;
  logic                                     old_epoch;
  int unsigned                              zero_cycles;
  longint unsigned                          flip_cycle;
  longint unsigned                          last_retire_cycle;

  // Keep table contents behind the slots
  cay_rdata_t                               table_mem             [longint unsigned];
  longint unsigned                          counter_mem           [int unsigned];
  logic                                     return_pending;
  int unsigned                              return_age;
  cay_rdata_t                               return_data;

  // Track keys and the sink
  key_t                                     pipe_q                [$];
  logic                                     result_q              [$];
  int unsigned                              in_flight             [2];
  bit                                       keys_on = 1'b1;
  int unsigned                              key_rate = 80;
  int unsigned                              sink_rate = 70;
  longint unsigned                          stall_until = 0;

  // Count events
  int unsigned                              slots_done;
  int unsigned                              reads_done;
  int unsigned                              flips_done;
  int unsigned                              retires_seen;
  int unsigned                              data_during_hold;
  int unsigned                              discards_seen;
  int unsigned                              invalid_seen;
  int unsigned                              range_seen;
  int unsigned                              drops;

  function automatic longint unsigned table_key(slot_bus_t bus);
    logic copy = double_buffered(bus.table_id) ? bus.epoch : 1'b0;
    return {bus.table_id, copy, bus.index};
  endfunction

  function automatic cay_rdata_t table_read(slot_bus_t bus);
    longint unsigned key = table_key(bus);
    cay_rdata_t value;
    if (bus.table_id == TableCounter) begin
      if (!counter_mem.exists(bus.index)) counter_mem[bus.index] = 1000 + 7 * bus.index;
      value = cay_rdata_t'(counter_mem[bus.index]);
      if (bus.clear) counter_mem[bus.index] = 0;
      return value;
    end
    if (table_mem.exists(key)) return table_mem[key];
    for (int w = 0; w < StagingWords; w++) value[32*w+:32] = 32'(key) ^ (32'h9e37_79b9 * (w + 1));
    return value;
  endfunction

  task automatic model_reset();
    fifo_q.delete();
    expected_slots.delete();
    pipe_q.delete();
    result_q.delete();
    staging         = '0;
    model_epoch     = 1'b0;
    error_latched   = 1'b0;
    status          = '0;
    expect_req      = 1'b0;
    expect_errors   = '0;
    slot_held       = 1'b0;
    marker_active   = 1'b0;
    marker_age      = 0;
    read_pending    = 1'b0;
    expect_readback = 1'b0;
    drain_expected  = 1'b0;
    zero_cycles     = 0;
    return_pending  = 1'b0;
    clear_request   = 1'b0;
    in_flight[0]    = 0;
    in_flight[1]    = 0;
  endtask

  // Predict the effect of one popped entry
  task automatic predict(cay_cmd_entry_t entry);
    cay_cmd_reg_t command;
    verdict_e     result;
    slot_bus_t    bus;

    if (error_latched) begin
      expect_errors[2] = 1'b1;
      discards_seen++;
      return;
    end
    if (entry.kind == EntryData) begin
      if (32'(entry.word) >= StagingWords) fail("DATA word outside the staging buffer");
      else staging[entry.word] = entry.payload;
      if (slot_held) data_during_hold++;
      return;
    end

    command = cay_cmd_reg_t'(entry.payload);
    result  = verdict(entry.payload);
    if (result == VerdictInvalid) begin
      expect_errors[0] = 1'b1;
      error_latched    = 1'b1;
      invalid_seen++;
      return;
    end
    if (result == VerdictRange) begin
      expect_errors[1] = 1'b1;
      error_latched    = 1'b1;
      range_seen++;
      return;
    end

    if (command.opcode == OpFlip) begin
      if (slot_held) fail("FLIP popped while a slot is held");
      old_epoch      = model_epoch;
      model_epoch    = !model_epoch;
      drain_expected = 1'b1;
      zero_cycles    = 0;
      flip_cycle     = cycle;
      flips_done++;
      return;
    end

    if (slot_held) fail("WRITE or READ popped while a slot is held");
    bus.op       = (command.opcode == OpWrite) ? SlotWrite : SlotRead;
    bus.table_id = cay_table_e'(command.table_id);
    bus.clear    = command.clear;
    bus.epoch    = !model_epoch;
    bus.index    = command.index;
    bus.data     = SlotDataBits'(staging);
    expected_slots.push_back(bus);
    expect_req = 1'b1;
    slot_held  = 1'b1;
    if (bus.op == SlotRead) read_pending = 1'b1;
  endtask

  // Check the engine outputs each cycle, then drive the next inputs
  always @(posedge clk) begin
    cay_cmd_entry_t                   popped;
    logic           [StatusWidth-1:0] status_next;
    bit                               expect_ready;
    key_t                             key;
    logic                             fired;

    cycle++;
    if (cycle > TimeoutCycles) begin
      fail("time-out");
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n) begin
      // Check outputs in reset
      if (epoch !== 1'b0 || slot_req !== 1'b0 || slot_bus !== '0 || retire !== 1'b0
          || busy !== 1'b0 || drain_pending !== 1'b0 || readback_set !== 1'b0
          || readback !== '0 || {err_invalid, err_range, err_discarded} !== 3'b000) begin
        fail("outputs not in their reset state during reset");
      end
      model_reset();
      if (host_q.size() != 0) fifo_q.push_back(host_q.pop_front());
      cmd_valid   <= (fifo_q.size() != 0);
      cmd         <= (fifo_q.size() != 0) ? fifo_q[0] : '0;
      halt        <= 1'b0;
      flush       <= 1'b0;
      slot_grant  <= 1'b0;
      rd_valid    <= 1'b0;
      rd_data     <= '0;
      result_fire <= 1'b0;
      accept      <= keys_on;
    end else begin
      // Check error pulses, one cycle after the pop
      if ({err_discarded, err_range, err_invalid} !== expect_errors) begin
        fail($sformatf(
             "error pulses %b, expected %b", {err_discarded, err_range, err_invalid}, expect_errors
             ));
      end
      expect_errors = '0;
      status_next   = status;
      if (flush) status_next = status_next & ~clear_mask;
      status_next = status_next | {1'b0, err_discarded, err_range, err_invalid, 1'b0};

      // Check read-back capture, one cycle after the return
      if (readback_set !== expect_readback) fail("read-back set pulse out of place");
      if (readback_set && readback !== expected_readback) fail("read-back data differs");
      if (readback_set) reads_done++;
      expect_readback = 1'b0;
      if (window_rd_valid) begin
        expect_readback   = 1'b1;
        expected_readback = window_rd_data;
      end
      if (rd_valid) read_pending = 1'b0;

      // Check the slot request, one cycle after the pop
      if (slot_req !== expect_req)
        fail($sformatf("slot request %b, expected %b", slot_req, expect_req));
      if (slot_req && expected_slots.size() != 0 && slot_bus !== expected_slots[0]) begin
        fail("slot bus differs from the command and staging data at the request");
      end
      expect_req = 1'b0;

      // Follow the marker, hold the bus and access the table
      if (slot_grant) begin
        if (expected_slots.size() == 0) begin
          fail("grant without a slot");
        end else begin
          marker_bus = expected_slots.pop_front();
        end
        marker_active = 1'b1;
        marker_age    = 0;
        if (slot_bus !== marker_bus) fail("slot bus changed before the grant");
      end else if (marker_active) begin
        marker_age++;
        if (marker_age < SlotHoldCycles) begin
          if (slot_bus !== marker_bus)
            fail($sformatf("slot bus changed %0d cycles after grant", marker_age));
        end else begin
          if (slot_bus.op !== SlotIdle) fail("slot bus not idle after the hold");
          marker_active = 1'b0;
          slot_held     = 1'b0;
          slots_done++;
        end
      end
      if (!slot_held && slot_bus.op !== SlotIdle) fail("slot bus active without a slot");

      if (marker_active && marker_age == read_point(marker_bus)) begin
        if (marker_bus.op == SlotWrite) begin
          table_mem[table_key(marker_bus)] = cay_rdata_t'(marker_bus.data);
        end else begin
          return_pending = 1'b1;
          return_age     = read_point(marker_bus) + return_latency(marker_bus);
          return_data    = table_read(marker_bus);
        end
      end
      rd_valid <= 1'b0;
      rd_data  <= random_return();
      if (return_pending && marker_active && marker_age + 1 == return_age) begin
        rd_valid <= 1'b1;
        rd_data  <= ReadBits'(return_data);
        return_pending = 1'b0;
      end

      // Check epoch, drain and retire
      if (epoch !== model_epoch) fail("epoch differs");
      if (retire) begin
        if (!drain_expected) begin
          fail("retire without a FLIP");
        end else if (in_flight[old_epoch] != 0) begin
          fail($sformatf("retire with %0d old-epoch keys in flight", in_flight[old_epoch]));
        end
        drain_expected    = 1'b0;
        last_retire_cycle = cycle;
        retires_seen++;
      end else if (drain_expected) begin
        if (!drain_pending) fail("drain pending low during the drain");
        if (in_flight[old_epoch] == 0) begin
          zero_cycles++;
          if (zero_cycles > RetireBound) fail("no retire after the drain");
        end
      end else if (drain_pending) begin
        fail("drain pending without a FLIP");
      end

      // Check busy while anything is in progress
      if ((slot_held || drain_expected || retire || read_pending) && !busy) begin
        fail("busy low while a command is in progress");
      end

      // Move keys in and results out
      if (accept) begin
        if (slot_grant) fail("key accepted in a slot cycle");
        key.epoch = epoch;
        key.cycle = cycle;
        pipe_q.push_back(key);
        in_flight[epoch]++;
      end
      if (result_fire) begin
        fired = result_q.pop_front();
        if (fired !== result_epoch) fail("result epoch out of order");
        if (in_flight[fired] == 0) fail("result without a key");
        else in_flight[fired]--;
      end
      while (pipe_q.size() != 0 && pipe_q[0].cycle + Latency - 1 <= cycle) begin
        key = pipe_q.pop_front();
        result_q.push_back(key.epoch);
      end

      // Check the ready against the rules and take the pop
      expect_ready = cmd_valid && !flush && !drain_expected
                   && (error_latched || (cmd.kind == EntryData) || !slot_held);
      if (cmd_ready !== expect_ready) begin
        fail($sformatf("command ready %b, expected %b", cmd_ready, expect_ready));
      end
      if (cmd_valid && cmd_ready) begin
        popped = fifo_q.pop_front();
        if (popped !== cmd) fail("FIFO model out of step");
        predict(popped);
      end

      // Apply flush and status
      if (flush) begin
        fifo_q.delete();
        staging = '0;
      end
      status = status_next;
      if (flush) error_latched = |status[StatusWidth-2:0];

      // Push one host write a cycle
      if (!flush && host_q.size() != 0) begin
        if (fifo_q.size() < CmdFifoDepth) begin
          fifo_q.push_back(host_q.pop_front());
        end else if (drop_when_full) begin
          void'(host_q.pop_front());
          status[0]     = 1'b1;
          error_latched = 1'b1;
          drops++;
        end
      end
      if (fifo_q.size() > fifo_peak) fifo_peak = fifo_q.size();

      // Drive the next inputs
      cmd_valid <= (fifo_q.size() != 0);
      cmd       <= (fifo_q.size() != 0) ? fifo_q[0] : cay_cmd_entry_t'({$urandom, $urandom});
      halt      <= |status[StatusWidth-2:0];
      flush     <= 1'b0;
      if (clear_request) begin
        flush <= |clear_request_mask[StatusWidth-2:0];
        clear_mask    = clear_request_mask;
        clear_request = 1'b0;
      end
      slot_grant <= slot_req;
      accept <= keys_on && ($urandom_range(
          99
      ) < key_rate) && (pipe_q.size() + result_q.size() < ResultQueueDepth) && !slot_req;
      result_fire <= (result_q.size() != 0) && (cycle >= stall_until) && ($urandom_range(
          99
      ) < sink_rate);
      result_epoch <= (result_q.size() != 0) ? result_q[0] : 1'b0;
    end
  end

  // Read the window every cycle, checking READBACK words and the read-back valid bit against a
  // model that follows the window's returns and the READ commands written to CMD. A capture sets
  // read-back valid only when no other READ written to CMD is still open.
  int unsigned                read_pushes = 0;
  int unsigned                window_reads = 0;
  int unsigned                window_read_pushes = 0;
  logic        [ReadBits-1:0] readback_model;
  bit                         set_model;
  bit                         valid_model;
  bit                         pushed_last;
  int unsigned                reads_open;
  bit                         window_expect;
  logic        [        31:0] window_expected;
  logic        [        31:0] window_mask;
  bit                         taken_expect;
  logic        [        31:0] taken_expected;
  logic        [        31:0] taken_mask;

  always @(posedge clk) begin
    cay_rdata_t words;

    if (!rst_n) begin
      readback_model = '0;
      set_model      = 1'b0;
      valid_model    = 1'b0;
      pushed_last    = 1'b0;
      reads_open     = 0;
      window_expect  = 1'b0;
      taken_expect   = 1'b0;
      read_pushes    = 0;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      awaddr  <= '0;
      wdata   <= '0;
      arvalid <= 1'b0;
      araddr  <= '0;
    end else begin
      // Check the response to the read taken two edges ago, which executed in the last cycle
      if (rvalid !== window_expect) begin
        fail($sformatf("window read response %b, expected %b", rvalid, window_expect));
      end else if (window_expect && (((rdata ^ window_expected) & window_mask) != '0)) begin
        fail($sformatf(
             "window read returned 0x%08h, expected 0x%08h under mask 0x%08h",
             rdata,
             window_expected,
             window_mask
             ));
      end
      window_expect   = taken_expect;
      window_expected = taken_expected;
      window_mask     = taken_mask;
      taken_expect    = 1'b0;

      // Step the model with the write taken at the last edge, which executed in the last cycle.
      // A READ written to CMD in the cycle of a set clears read-back valid.
      if (pushed_last) valid_model = 1'b0;
      else if (set_model && reads_open == 0) valid_model = 1'b1;
      set_model = window_rd_valid;
      if (window_rd_valid) readback_model = window_rd_data;
      reads_open  = reads_open + int'(pushed_last) - int'(window_rd_valid);
      pushed_last = awvalid && awready && (wdata[2:0] == OpRead);
      if (pushed_last) window_read_pushes++;

      // Predict the read taken at this edge from the registers of its execute cycle
      if (arvalid && arready) begin
        words        = StagingBits'(readback_model);
        taken_expect = 1'b1;
        if (araddr == AddrEngine) begin
          taken_expected = 32'(valid_model) << ReadbackValidBit;
          taken_mask     = 32'd1 << ReadbackValidBit;
        end else begin
          taken_expected = words[32*int'(araddr[7:2])+:32];
          taken_mask     = '1;
        end
        window_reads++;
      end

      // Write a READ to CMD for each READ the host sends, and now and then at random
      if (!awvalid || awready) begin
        if (read_pushes != 0 || $urandom_range(63) == 0) begin
          if (read_pushes != 0) read_pushes--;
          awvalid <= 1'b1;
          wvalid  <= 1'b1;
          awaddr  <= AddrCmd;
          wdata   <= {16'd0, 7'd0, 5'(TableAction), 1'b0, 3'(OpRead)};
        end else begin
          awvalid <= 1'b0;
          wvalid  <= 1'b0;
        end
      end

      // Read ENGINE or a random READBACK word
      arvalid <= 1'b1;
      if ($urandom_range(7) == 0) araddr <= AddrEngine;
      else araddr <= AddrReadback + 12'(4 * $urandom_range(StagingWords - 1));
    end
  end

  // Drive the host

  task automatic tick(int unsigned count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic push(cay_cmd_entry_t entry);
    host_q.push_back(entry);
  endtask

  task automatic push_data(int unsigned word, logic [31:0] value);
    push(data_entry(word, value));
  endtask

  task automatic push_command(int unsigned opcode, int unsigned table_code, int unsigned index,
                              bit clear = 1'b0);
    push(command_entry(opcode, table_code, index, clear));
    if (opcode == OpRead) read_pushes++;
  endtask

  // Stage random words and write them, one host write a cycle
  task automatic stage_and_write(int unsigned table_code, int unsigned index,
                                 int unsigned words = StagingWords);
    for (int unsigned w = 0; w < words; w++) begin
      push_data(w, $urandom);
      tick();
    end
    push_command(OpWrite, table_code, index);
    tick();
  endtask

  // Send one command and wait until the engine has finished it
  task automatic run_command(int unsigned opcode, int unsigned table_code, int unsigned index,
                             bit clear = 1'b0);
    push_command(opcode, table_code, index, clear);
    tick();
    wait_quiet();
  endtask

  function automatic bit quiet();
    return host_q.size() == 0 && fifo_q.size() == 0 && expected_slots.size() == 0 && !slot_held
        && !drain_expected && !read_pending && !expect_req && expect_errors == '0
        && !expect_readback && !clear_request && !flush;
  endfunction

  task automatic wait_quiet(int unsigned limit = 20000);
    int unsigned waited = 0;
    while (!quiet()) begin
      tick();
      waited++;
      if (waited > limit) begin
        fail("engine did not finish");
        return;
      end
    end
    tick(2);
    if (!quiet()) wait_quiet(limit);
    else if (busy) fail("busy high with nothing in progress");
  endtask

  task automatic write_status(logic [StatusWidth-1:0] mask);
    clear_request      = 1'b1;
    clear_request_mask = mask;
    tick(2);
  endtask

  // Wait for the discards to finish, then clear until the status stays clear
  task automatic recover();
    int unsigned tries = 0;
    wait_quiet();
    while (status[StatusWidth-2:0] != '0) begin
      write_status(status);
      tick(2);
      tries++;
      if (tries > 4) begin
        fail("status does not clear");
        return;
      end
    end
  endtask

  function automatic int unsigned valid_index(int unsigned table_code);
    case (table_code)
      0: return $urandom_range(15);
      1, 4, 5, 6: return 0;
      2, 3: return $urandom_range(7);
      7, 8: return ($urandom_range(15, 1) << 10) | $urandom_range(TrieWords - 1);
      9, 10: return $urandom_range(TrieResults - 1);
      default: return $urandom_range(RuleCount - 1);
    endcase
  endfunction

  function automatic int unsigned image_words(int unsigned table_code);
    case (table_code)
      0, 1, 2, 3, 12: return 1;
      4, 9, 10, 13: return 2;
      11: return 5;
      7, 8: return 32;
      default: return StagingWords;
    endcase
  endfunction

  task automatic start_phase(string name);
    wait_quiet();
    phase = name;
    $display("[%0d] phase %s (slots %0d, reads %0d, flips %0d, errors %0d)", cycle, name,
             slots_done, reads_done, flips_done, errors);
  endtask

  // Read every table present that can be read
  task automatic read_each_table();
    for (int unsigned t = 0; t < 15; t++) begin
      if (!table_in_build(t) || t == TableRule) continue;
      run_command(OpRead, t, valid_index(t));
    end
  endtask

  // Run the tests

  // Write every table present, then read back what can be read
  task automatic test_each_table();
    for (int unsigned t = 0; t < 15; t++) begin
      if (!table_in_build(t) || t == TableCounter) continue;
      stage_and_write(t, valid_index(t), image_words(t));
      wait_quiet();
    end
    read_each_table();
  endtask

  // Stage a second node while the first write holds the bus
  task automatic test_staging_during_hold();
    int unsigned count_before = data_during_hold;
    stage_and_write(TableDstRoot, 0);
    stage_and_write(TableDstTrie, (4 << 10) | 3, 32);
    stage_and_write(TableAction, 17, 2);
    wait_quiet();
    if (data_during_hold < count_before + 30) fail("DATA was not staged while a slot was held");
  endtask

  // One table write every 64 cycles, each staged from one host write a cycle
  task automatic test_throughput(int unsigned writes, int unsigned period);
    longint unsigned start = cycle;
    int unsigned     slots_before = slots_done;
    int unsigned     table_code;
    fifo_peak = 0;
    for (int unsigned i = 0; i < writes; i++) begin
      table_code = (i % 3 == 0) ? TableDstRoot : ((i % 3 == 1) ? TableDstTrie : TableAction);
      if (SrcTrieEn && i % 4 == 3) table_code = TableSrcRoot;
      stage_and_write(table_code, valid_index(table_code), image_words(table_code));
      while (cycle < start + longint'(i + 1) * period) tick();
    end
    wait_quiet();
    if (slots_done - slots_before != writes) fail("writes lost in the throughput run");
    if (cycle > start + longint'(writes) * period + period) begin
      fail($sformatf("%0d writes took %0d cycles", writes, cycle - start));
    end
    if (fifo_peak >= CmdFifoDepth) fail("command FIFO filled at one write every period");
    $display("[%0d] %0d writes at one every %0d cycles: done in %0d cycles, FIFO peak %0d", cycle,
             writes, period, cycle - start, fifo_peak);
  endtask

  // Flip right behind a write to each double-buffered table, with and without keys
  task automatic test_flip_behind_write();
    for (int pass = 0; pass < 2; pass++) begin
      keys_on = (pass == 1);
      for (int unsigned t = 0; t <= 6; t++) begin
        if (!table_in_build(t)) continue;
        stage_and_write(t, valid_index(t), image_words(t));
        run_command(OpFlip, 0, 0);
      end
    end
    keys_on = 1'b1;
  endtask

  // Flip under a long sink stall, with a write queued behind it
  task automatic test_drain_under_stall();
    longint unsigned stall_end;
    key_rate = 100;
    tick(100);
    stall_end   = cycle + 1500;
    stall_until = stall_end;
    tick(50);
    push_command(OpFlip, 0, 0);
    tick();
    stage_and_write(TableDefaultAction, 0, 2);
    wait_quiet(5000);
    if (last_retire_cycle < stall_end) fail("retire before the stalled sink drained");
    key_rate = 80;
  endtask

  // Read every readable table, and a counter with and without clear
  task automatic test_reads();
    read_each_table();
    if (CountersEn) begin
      for (int unsigned i = 0; i < 3; i++) begin
        run_command(OpRead, TableCounter, 100 + i);
        run_command(OpRead, TableCounter, 100 + i, 1'b1);
        if (returned[63:0] != 64'(1000 + 7 * (100 + i))) fail("counter read-back wrong");
        run_command(OpRead, TableCounter, 100 + i);
        if (returned[63:0] != 64'd0) fail("counter not cleared by READ with clear");
      end
      push_command(OpRead, TableCounter, 2047, 1'b1);
      push_command(OpRead, TableCounter, 2047);
      tick(2);
      wait_quiet();
      if (returned[63:0] != 64'd0) fail("READ behind READ with clear saw the old count");
    end
  endtask

  // Halt on a command error until the host clears it
  task automatic test_error_halt();
    logic start_epoch;
    int unsigned slots_before;

    // Send an invalid table code, then a full update behind it
    start_epoch  = model_epoch;
    slots_before = slots_done;
    push_data(0, 32'h1111_1111);
    push_command(OpWrite, 20, 0);
    push_data(0, 32'h2222_2222);
    push_command(OpWrite, TableDefaultAction, 0);
    push_command(OpFlip, 0, 0);
    push_command(OpRead, TableAction, 5);
    tick(6);
    wait_quiet();
    if (model_epoch != start_epoch || slots_done != slots_before) fail("command ran while halted");
    if (status[1] != 1'b1 || status[3] != 1'b1) fail("invalid and discarded not both set");
    recover();

    // Send a range error, then the same update behind it
    push_command(OpWrite, TableClass, 16);
    push_command(OpFlip, 0, 0);
    tick(2);
    wait_quiet();
    if (model_epoch != start_epoch) fail("FLIP ran behind a range error");
    recover();

    // Resend the update
    stage_and_write(TableDefaultAction, 0, 2);
    run_command(OpFlip, 0, 0);
    if (model_epoch == start_epoch) fail("FLIP did not run after recovery");

    // Overflow the FIFO with commands behind a held slot
    drop_when_full = 1'b1;
    stage_and_write(TableDstTrie, (2 << 10) | 1, 32);
    for (int i = 0; i < 70; i++) push_command(OpWrite, TableAction, i);
    tick(80);
    wait_quiet();
    drop_when_full = 1'b0;
    if (status[0] != 1'b1) fail("overflow not set");
    recover();
  endtask

  // Overflow the FIFO during a drain, so every command is discarded after it
  task automatic test_overflow_during_drain();
    logic        start_epoch;
    int unsigned slots_before;
    key_rate = 100;
    tick(100);
    stall_until = cycle + 600;
    push_command(OpFlip, 0, 0);
    tick(3);
    start_epoch    = model_epoch;
    slots_before   = slots_done;
    drop_when_full = 1'b1;
    for (int i = 0; i < 4; i++) begin
      for (int w = 0; w < 32; w++) push_data(w, $urandom);
      push_command(OpWrite, TableDstTrie, (1 << 10) | i);
    end
    push_command(OpFlip, 0, 0);
    wait_quiet(5000);
    drop_when_full = 1'b0;
    if (model_epoch != start_epoch || slots_done != slots_before) begin
      fail("command ran after an overflow during the drain");
    end
    recover();
    for (int i = 0; i < 4; i++) stage_and_write(TableDstTrie, (1 << 10) | i, 32);
    wait_quiet();
    key_rate = 80;
  endtask

  // Flush the FIFO and the staging buffer with a status write
  task automatic test_flush();
    // Flush with no error set
    for (int w = 0; w < 4; w++) push_data(w, 32'hdead_0000 | w);
    tick(8);
    write_status(5'b00001);
    run_command(OpWrite, TableDefaultAction, 0);

    // Clear early while the discards still run, with entries queued behind a drain
    key_rate = 100;
    tick(60);
    stall_until = cycle + 200;
    push_command(OpFlip, 0, 0);
    tick(3);
    push_command(OpWrite, 25, 0);
    for (int i = 0; i < 40; i++) push_data(i % StagingWords, $urandom);
    while (drain_expected) tick();
    tick(6);
    if (fifo_q.size() == 0) fail("early clear found the FIFO empty");
    write_status(status | 5'b00110);
    recover();
    key_rate = 80;
    run_command(OpWrite, TableAction, 3);
  endtask

  // Sweep every opcode, table and clear bit over the edges of each index range
  task automatic test_decode_sweep();
    int unsigned indexes[$];
    int unsigned tested = 0;
    for (int unsigned t = 0; t < TableCodes; t++) begin
      indexes = '{0, 1, 7, 8, 15, 16, 2047, 2048, 16383, 16384, 65535};
      indexes.push_back((1 << 10) | 0);
      indexes.push_back((15 << 10) | (TrieWords - 1));
      indexes.push_back((15 << 10) | TrieWords);
      indexes.push_back((0 << 10) | 5);
      indexes.push_back((1 << 14) | (1 << 10));
      indexes.push_back(TrieResults - 1);
      indexes.push_back(TrieResults);
      for (int unsigned opcode = 0; opcode < 8; opcode++) begin
        for (int clear = 0; clear < 2; clear++) begin
          foreach (indexes[i]) begin
            if (opcode == OpFlip && (t > 1 || i > 1)) continue;
            run_command(opcode, t, indexes[i] & 16'hffff, clear[0]);
            if (status[StatusWidth-2:0] != '0) recover();
            tested++;
          end
        end
      end
    end
    $display("[%0d] decode sweep: %0d commands, %0d invalid, %0d range", cycle, tested,
             invalid_seen, range_seen);
  endtask

  // Mix random commands, flips, stalls and errors
  task automatic test_random(int unsigned operations);
    int unsigned choice;
    int unsigned table_code;
    for (int unsigned n = 0; n < operations; n++) begin
      choice = $urandom_range(99);
      sink_rate = $urandom_range(100, 20);
      if (choice < 5) stall_until = cycle + $urandom_range(400);
      if (choice < 40) begin
        table_code = $urandom_range(14);
        if (table_in_build(table_code) && table_code != TableCounter) begin
          for (int w = 0; w < int'(image_words(table_code)); w++) push_data(w, $urandom);
          push_command(OpWrite, table_code, valid_index(table_code));
        end
      end else if (choice < 60) begin
        table_code = $urandom_range(14);
        if (table_in_build(table_code) && table_code != TableRule) begin
          push_command(OpRead, table_code, valid_index(table_code),
                       (table_code == TableCounter) && $urandom_range(1));
        end
      end else if (choice < 72) begin
        push_command(OpFlip, 0, 0);
      end else if (choice < 80) begin
        push(cay_cmd_entry_t'({1'b0, 6'd0, $urandom}));
      end else if (choice < 95) begin
        push_data($urandom_range(StagingWords - 1), $urandom);
      end else begin
        push_command(OpWrite, $urandom_range(14), $urandom_range(65535));
      end
      tick($urandom_range(3));
      if ($urandom_range(99) < 10) wait_quiet(5000);
      if (status[StatusWidth-2:0] != '0 && $urandom_range(99) < 30) recover();
    end
    sink_rate = 70;
    recover();
  endtask

  // Reset with a slot held, a drain pending and commands queued, then send a command at once
  task automatic test_reset_mid_traffic();
    key_rate = 100;
    tick(60);
    stall_until = cycle + 300;
    push_command(OpFlip, 0, 0);
    stage_and_write(TableDstTrie, (3 << 10) | 9, 32);
    tick(5);
    stall_until = 0;
    stage_and_write(TableAction, 9, 2);
    tick($urandom_range(30, 5));
    if (!drain_expected && !slot_held) fail("reset test did not reach mid-traffic");
    #2 rst_n = 1'b0;
    tick(3);
    push_command(OpWrite, TableAction, 11);
    tick();
    rst_n = 1'b1;
    tick();
    wait_quiet();
    if (model_epoch != 1'b0) fail("epoch not reset");
    key_rate = 80;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display(
        "engine_tb: build SrcTrieEn=%0d PortRangeEn=%0d CountersEn=%0d TrieWords=%0d TrieResults=%0d seed %0d",
        SrcTrieEn, PortRangeEn, CountersEn, TrieWords, TrieResults, seed);

    // Assert reset with an edge, so the flops leave their random initial state at once
    #1 rst_n = 1'b0;
    tick(4);
    rst_n = 1'b1;
    tick(2);

    start_phase("each table");
    test_each_table();
    start_phase("staging during hold");
    test_staging_during_hold();
    start_phase("throughput");
    test_throughput(24, 64);
    start_phase("flip behind write");
    test_flip_behind_write();
    start_phase("drain under stall");
    test_drain_under_stall();
    start_phase("reads");
    test_reads();
    start_phase("error halt");
    test_error_halt();
    start_phase("overflow during drain");
    test_overflow_during_drain();
    start_phase("flush");
    test_flush();
    start_phase("decode sweep");
    test_decode_sweep();
    start_phase("random");
    test_random(1500);
    start_phase("reset mid-traffic");
    test_reset_mid_traffic();
    start_phase("done");

    $display("engine_tb: %0d slots, %0d reads, %0d flips, %0d retires, %0d discards, %0d drops",
             slots_done, reads_done, flips_done, retires_seen, discards_seen, drops);
    $display("engine_tb: %0d window reads, %0d READ commands written to the window", window_reads,
             window_read_pushes);
    if (retires_seen == 0 || flips_done == 0 || discards_seen == 0 || slots_done == 0
        || window_reads == 0 || window_read_pushes == 0) begin
      fail("a test group ran no case");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
