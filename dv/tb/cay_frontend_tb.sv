// Front end and range encoder testbench

module cay_frontend_tb;
  import cay_acl_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned HistoryDepth = 64;
  localparam int unsigned CreditLimit = ResultQueueDepth;
  localparam int unsigned ReadDeadline = 4;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned MeasureCycles = 2000;
  localparam int unsigned SlotPeriod = 64;
  localparam int unsigned SlotPeriods = 40;
  localparam int unsigned RandomCycles = 60000;
  localparam int unsigned DenseCycles = 3000;
  localparam int unsigned ResetRounds = 6;
  localparam int unsigned TimeLimit = 20_000_000;
  localparam int unsigned SlotDataWords = (SlotDataBits + 31) / 32;

  typedef logic [SlotDataBits-1:0] slot_data_t;

  typedef enum {
    CmdSlot,
    CmdFlip
  } cmd_kind_e;

  typedef struct {
    cmd_kind_e    kind;
    cay_slot_op_e op;
    cay_table_e   table_id;
    int unsigned  index;
    slot_data_t   data;
    bit           fixed_epoch;
    bit           current;
    bit           epoch;
  } engine_cmd_t;

  typedef struct {
    cay_key_t              key;
    bit                    check_mask;
    logic [BankCount-1:0]  mask;
    bit                    check_ranges;
    logic [RangeCount-1:0] src_range;
    logic [RangeCount-1:0] dst_range;
  } directed_key_t;

  typedef struct {
    bit                    valid;
    bit                    slot;
    bit                    epoch;
    cay_key_t              key;
    logic [BankCount-1:0]  bank_mask;
    logic [RangeCount-1:0] src_range;
    logic [RangeCount-1:0] dst_range;
    bit                    check_mask;
    logic [BankCount-1:0]  known_mask;
    bit                    check_ranges;
    logic [RangeCount-1:0] known_src;
    logic [RangeCount-1:0] known_dst;
  } pipe_entry_t;

  typedef struct {
    int unsigned due;
    bit          epoch;
  } result_t;

  // Clock and reset
  logic clk;
  logic rst_ni;

  always begin
    clk = 1'b0;
    #(HalfPeriod);
    clk = 1'b1;
    #(HalfPeriod);
  end

  // Unit connections
  logic                                  key_valid;
  logic                                  key_ready;
  cay_key_t                              key;
  logic                                  enable;
  logic                                  epoch;
  logic                                  slot_req;
  logic                                  slot_grant;
  logic                                  credit_return;
  logic                                  accept;
  logic                                  accept_epoch;
  logic                                  slot_load;
  cay_slot_ctl_t                         slot_ctl;
  slot_data_t                            slot_data;
  logic                                  retire;
  logic                                  frontend_rd_valid;
  logic           [FrontEndReadBits-1:0] frontend_rd_data;
  logic                                  range_rd_valid;
  logic           [   RangeReadBits-1:0] range_rd_data;
  cay_trie_req_t                         trie_req;
  cay_range_req_t                        range_req;
  cay_side_t                             side;
  logic           [      RangeCount-1:0] src_range;
  logic           [      RangeCount-1:0] dst_range;

  cay_key_frontend u_frontend (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .test_en_i      (1'b0),
      .key_valid_i    (key_valid),
      .key_ready_o    (key_ready),
      .key_i          (key),
      .enable_i       (enable),
      .epoch_i        (epoch),
      .slot_req_i     (slot_req),
      .slot_grant_o   (slot_grant),
      .credit_return_i(credit_return),
      .accept_o       (accept),
      .accept_epoch_o (accept_epoch),
      .slot_load_i    (slot_load),
      .slot_ctl_i     (slot_ctl),
      .slot_data_i    (slot_data[FrontEndSlotBits-1:0]),
      .retire_i       (retire),
      .rd_valid_o     (frontend_rd_valid),
      .rd_data_o      (frontend_rd_data),
      .trie_req_o     (trie_req),
      .range_req_o    (range_req),
      .side_o         (side)
  );

  cay_port_range u_range (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .test_en_i  (1'b0),
      .epoch_i    (epoch),
      .req_i      (range_req),
      .src_range_o(src_range),
      .dst_range_o(dst_range),
      .slot_load_i(slot_load),
      .slot_ctl_i (slot_ctl),
      .slot_data_i(slot_data[RangeSlotBits-1:0]),
      .retire_i   (retire),
      .rd_valid_o (range_rd_valid),
      .rd_data_o  (range_rd_data)
  );

  // Stimulus settings
  int unsigned key_rate = 0;
  int unsigned stall_rate = 0;
  int unsigned slot_rate = 0;
  int unsigned flip_rate = 0;
  int unsigned current_write_rate = 0;
  bit dense_slots = 1'b0;
  int unsigned enable_delay = 0;
  int unsigned enable_count = 0;

  // Engine state
  engine_cmd_t engine_cmds[$];
  int unsigned hold_count = 0;
  bit draining = 1'b0;
  bit last_slot_req = 1'b0;
  bit slot_req_next = 1'b0;
  bit flip_next = 1'b0;

  // Model the slot register of both units from what the engine loads
  cay_slot_ctl_t slot_held;
  slot_data_t slot_held_data;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_held      <= '0;
      slot_held_data <= '0;
    end else begin
      slot_held.op <= slot_ctl.op;
      if (slot_load) begin
        slot_held.table_id <= slot_ctl.table_id;
        slot_held.clear    <= slot_ctl.clear;
        slot_held.epoch    <= slot_ctl.epoch;
        slot_held.index    <= slot_ctl.index;
        slot_held_data     <= slot_data;
      end
    end
  end

  // Key source state
  directed_key_t directed_keys[$];
  bit presented_directed = 1'b0;

  // Model state
  cay_class_entry_t model_class[2][ClassCount];
  logic [BankCount-1:0] model_default[2];
  cay_range_t model_range[2][2][RangeCount];
  pipe_entry_t pipe[HistoryDepth];
  result_t sink[$];
  int outstanding = 0;
  int in_flight[2];
  bit plan_ready = 1'b0;
  bit prev_slot_req = 1'b0;
  bit frontend_pending = 1'b0;
  logic [ReadBits-1:0] frontend_expect;
  int unsigned frontend_deadline;
  bit range_pending = 1'b0;
  logic [ReadBits-1:0] range_expect;
  int unsigned range_deadline;

  // Counters
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned window_cycles = 0;
  int unsigned window_accepts = 0;
  int unsigned window_grants = 0;
  int unsigned total_accepts = 0;
  int unsigned total_keys_checked = 0;
  int unsigned total_reads = 0;
  int unsigned total_writes = 0;
  int unsigned total_retires = 0;
  int max_outstanding = 0;

  // Report a mismatch and stop after too many
  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) begin
      $display("Too many errors, stopping");
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  function automatic int unsigned draw(int unsigned choices);
    return $urandom_range(0, choices - 1);
  endfunction

  function automatic logic [RangeCount-1:0] reverse_bits(logic [RangeCount-1:0] value);
    for (int i = 0; i < RangeCount; i++) begin
      reverse_bits[i] = value[RangeCount-1-i];
    end
  endfunction

  // Fill a wide word with random bits
  function automatic slot_data_t random_wide();
    logic [32*SlotDataWords-1:0] value;
    for (int w = 0; w < SlotDataWords; w++) begin
      value[32*w+:32] = $urandom;
    end
    return slot_data_t'(value);
  endfunction

  function automatic logic [VrfWidth-1:0] pick_vrf();
    int unsigned choice;
    choice = draw(6);
    case (choice)
      0: return VrfWidth'(10'h005);
      1: return VrfWidth'(10'h155);
      2: return VrfWidth'(10'h255);
      3: return VrfWidth'(10'h105);
      default: return VrfWidth'($urandom);
    endcase
  endfunction

  function automatic logic [NextHdrWidth-1:0] pick_next_hdr();
    int unsigned choice;
    choice = draw(5);
    case (choice)
      0: return 8'd6;
      1: return 8'd17;
      2: return 8'd58;
      default: return NextHdrWidth'($urandom);
    endcase
  endfunction

  function automatic logic [PortWidth-1:0] pick_port();
    int unsigned choice;
    choice = draw(10);
    case (choice)
      0: return 16'd0;
      1: return 16'd1;
      2: return 16'd65535;
      3: return 16'd65534;
      4: return 16'd80;
      5: return 16'd443;
      6: return PortWidth'($urandom_range(1000, 1100));
      default: return PortWidth'($urandom);
    endcase
  endfunction

  function automatic cay_key_t random_key();
    cay_key_t k;
    k          = cay_key_t'(random_wide());
    k.vrf      = pick_vrf();
    k.next_hdr = pick_next_hdr();
    k.src_port = pick_port();
    k.dst_port = pick_port();
    return k;
  endfunction

  // Build a random class entry near the keys in use
  function automatic cay_class_entry_t random_class_entry();
    int unsigned choice;
    cay_class_entry_t e;
    e.valid          = ($urandom_range(0, 3) != 0);
    e.bank_mask      = BankCount'($urandom);
    e.vrf_value      = pick_vrf();
    e.next_hdr_value = pick_next_hdr();
    choice           = draw(4);
    case (choice)
      0: e.vrf_care = '1;
      1: e.vrf_care = 10'h300;
      2: e.vrf_care = '0;
      default: e.vrf_care = VrfWidth'($urandom);
    endcase
    choice = draw(3);
    case (choice)
      0: e.next_hdr_care = '1;
      1: e.next_hdr_care = '0;
      default: e.next_hdr_care = NextHdrWidth'($urandom);
    endcase
    return e;
  endfunction

  function automatic cay_range_t random_range();
    int unsigned choice;
    cay_range_t  r;
    choice = draw(7);
    case (choice)
      0: begin
        r.lo = 16'd0;
        r.hi = PortWidth'($urandom);
      end
      1: begin
        r.lo = PortWidth'($urandom);
        r.hi = 16'd65535;
      end
      2: begin
        r.lo = 16'd0;
        r.hi = 16'd65535;
      end
      3: begin
        r.lo = pick_port();
        r.hi = r.lo;
      end
      4: begin
        r.lo = PortWidth'($urandom_range(1000, 1100));
        r.hi = PortWidth'($urandom_range(1000, 1100));
      end
      default: begin
        r.lo = PortWidth'($urandom);
        r.hi = PortWidth'($urandom);
      end
    endcase
    return r;
  endfunction

  // Draw a random slot command, some aimed at tables of other units
  function automatic engine_cmd_t random_slot_cmd();
    int unsigned choice;
    engine_cmd_t cmd;
    cmd.kind        = CmdSlot;
    cmd.op          = ($urandom_range(0, 9) < 6) ? SlotWrite : SlotRead;
    cmd.data        = random_wide();
    cmd.fixed_epoch = 1'b0;
    cmd.current     = 1'b0;
    cmd.epoch       = 1'b0;
    choice          = draw(10);
    case (choice)
      0, 1, 2: begin
        cmd.table_id = TableClass;
        cmd.index = $urandom_range(0, ClassCount - 1);
        cmd.data[ClassEntryBits-1:0] = random_class_entry();
      end
      3: begin
        cmd.table_id = TableDefaultMask;
        cmd.index = 0;
      end
      4, 5: begin
        cmd.table_id = TableSrcRange;
        cmd.index = $urandom_range(0, RangeCount - 1);
        cmd.data[$bits(cay_range_t)-1:0] = random_range();
      end
      6, 7: begin
        cmd.table_id = TableDstRange;
        cmd.index = $urandom_range(0, RangeCount - 1);
        cmd.data[$bits(cay_range_t)-1:0] = random_range();
      end
      8: begin
        cmd.table_id = TableRule;
        cmd.index = $urandom_range(0, RuleCount - 1);
      end
      default: begin
        cmd.table_id = TableDstTrie;
        cmd.index = $urandom_range(0, 65535);
      end
    endcase

    // Reads pick either copy
    if (cmd.op == SlotRead) begin
      cmd.fixed_epoch = 1'b1;
      cmd.epoch       = 1'($urandom);
    end

    // Writes to the current copy are legal on the bus and test the write boundary
    if ((cmd.op == SlotWrite) && ($urandom_range(0, 99) < current_write_rate)) begin
      cmd.current = 1'b1;
    end
    return cmd;
  endfunction

  // Reset the model tables and pipeline history
  function automatic void model_reset();
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < ClassCount; i++) begin
        model_class[c][i] = '0;
      end
      model_default[c] = '1;
      for (int f = 0; f < 2; f++) begin
        for (int i = 0; i < RangeCount; i++) begin
          model_range[f][c][i] = '0;
        end
      end
      in_flight[c] = 0;
    end
    for (int i = 0; i < HistoryDepth; i++) begin
      pipe[i] = '{default: '0};
    end
    sink.delete();
    outstanding      = 0;
    plan_ready       = 1'b0;
    prev_slot_req    = 1'b0;
    frontend_pending = 1'b0;
    range_pending    = 1'b0;
  endfunction

  function automatic logic [BankCount-1:0] model_lookup(bit copy, logic [VrfWidth-1:0] vrf,
                                                        logic [NextHdrWidth-1:0] next_hdr);
    for (int i = 0; i < ClassCount; i++) begin
      cay_class_entry_t e;
      e = model_class[copy][i];
      if (e.valid && (((vrf ^ e.vrf_value) & e.vrf_care) == 0)
          && (((next_hdr ^ e.next_hdr_value) & e.next_hdr_care) == 0)) begin
        return e.bank_mask;
      end
    end
    return model_default[copy];
  endfunction

  function automatic logic [RangeCount-1:0] model_ranges(bit field, bit copy,
                                                         logic [PortWidth-1:0] port);
    logic [RangeCount-1:0] v;
    for (int i = 0; i < RangeCount; i++) begin
      v[i] = (int'(port) >= int'(model_range[field][copy][i].lo))
          && (int'(port) <= int'(model_range[field][copy][i].hi));
    end
    return v;
  endfunction

  function automatic pipe_entry_t pipe_at(int unsigned age);
    if (cycle < age) begin
      return '{default: '0};
    end
    return pipe[(cycle-age)%HistoryDepth];
  endfunction

  // Drive the inputs of one cycle
  function automatic void drive_cycle();
    engine_cmd_t cmd;
    bit          flipped;

    slot_req  = 1'b0;
    retire    = 1'b0;
    slot_load = 1'b0;

    if (!rst_ni) begin
      key_valid          = 1'($urandom);
      key                = random_key();
      presented_directed = 1'b0;
      enable             = 1'b0;
      enable_count       = enable_delay;
      epoch              = 1'b0;
      credit_return      = 1'b0;
      hold_count         = 0;
      draining           = 1'b0;
      last_slot_req      = 1'b0;
      slot_req_next      = 1'b0;
      flip_next          = 1'b0;
      slot_ctl           = '0;
      slot_data          = '0;
      return;
    end

    // Raise enable after its delay
    if (enable_count > 0) begin
      enable_count--;
    end
    enable = (enable_count == 0);

    // Present a key
    if (directed_keys.size() > 0) begin
      key_valid          = 1'b1;
      key                = directed_keys[0].key;
      presented_directed = 1'b1;
    end else begin
      key_valid          = ($urandom_range(0, 99) < key_rate);
      key                = random_key();
      presented_directed = 1'b0;
    end

    // Return a credit for each result the sink takes
    credit_return = (sink.size() > 0) && (sink[0].due <= cycle) &&
        ($urandom_range(0, 99) >= stall_rate);

    // Raise the request and flip that the engine registered last cycle
    slot_req = slot_req_next;
    slot_req_next = 1'b0;
    flipped = flip_next;
    if (flip_next) begin
      epoch     = !epoch;
      draining  = 1'b1;
      flip_next = 1'b0;
    end

    // Retire once the old epoch has drained
    if (draining && !flipped && (in_flight[!epoch] == 0)) begin
      retire   = 1'b1;
      draining = 1'b0;
    end

    // Plan the slot register of the next cycle, as the engine does
    if (hold_count > 0) begin
      hold_count--;
      if (hold_count == 0) begin
        slot_load         = 1'b1;
        slot_ctl          = '0;
        slot_ctl.table_id = cay_table_e'($urandom_range(0, 31));
        slot_ctl.epoch    = 1'($urandom);
        slot_ctl.index    = CmdIndexWidth'($urandom);
        slot_data         = random_wide();
      end
    end

    // Pop the next command
    if (!draining && (hold_count == 0) && !last_slot_req) begin
      if ((engine_cmds.size() == 0) && ($urandom_range(0, 999) < slot_rate)) begin
        engine_cmds.push_back(random_slot_cmd());
      end
      if ((engine_cmds.size() == 0) && ($urandom_range(0, 9999) < flip_rate)) begin
        cmd.kind = CmdFlip;
        engine_cmds.push_back(cmd);
      end
      if (engine_cmds.size() > 0) begin
        cmd = engine_cmds.pop_front();
        if (cmd.kind == CmdFlip) begin
          flip_next = 1'b1;
        end else begin
          slot_req_next     = 1'b1;
          slot_load         = 1'b1;
          slot_ctl.op       = cmd.op;
          slot_ctl.table_id = cmd.table_id;
          slot_ctl.clear    = 1'($urandom);
          slot_ctl.epoch    = cmd.fixed_epoch ? cmd.epoch : (cmd.current ? epoch : !epoch);
          slot_ctl.index    = CmdIndexWidth'(cmd.index);
          slot_data         = cmd.data;
          hold_count        = SlotHoldCycles + 1;
        end
      end else if (dense_slots && ($urandom_range(0, 99) < 30)) begin
        // Closely spaced idle markers stress admission without touching a table
        slot_req_next = 1'b1;
      end
    end
    last_slot_req = slot_req_next;

    // Offer junk on the held fields while no load is asked for
    if (!slot_load) begin
      slot_ctl.table_id = cay_table_e'($urandom_range(0, 31));
      slot_ctl.clear    = 1'($urandom);
      slot_ctl.epoch    = 1'($urandom);
      slot_ctl.index    = CmdIndexWidth'($urandom);
      slot_data         = random_wide();
    end
  endfunction

  // Check that a pipeline word matches the model
  function automatic void check_ctl(string where, cay_pipe_ctl_t ctl, pipe_entry_t e);
    if ((ctl.valid !== e.valid) || (ctl.slot !== e.slot)) begin
      fail($sformatf(
           "%s ctl valid %b slot %b, expected valid %b slot %b",
           where,
           ctl.valid,
           ctl.slot,
           e.valid,
           e.slot
           ));
    end else if ((e.valid || e.slot) && (ctl.epoch !== e.epoch)) begin
      fail($sformatf("%s epoch %b, expected %b", where, ctl.epoch, e.epoch));
    end
  endfunction

  // Apply or expect a slot at the class table read point
  function automatic void class_read_point(ref pipe_entry_t e);
    if (e.valid) begin
      e.bank_mask = model_lookup(e.epoch, e.key.vrf, e.key.next_hdr);
    end
    if (!e.slot || (slot_held.op == SlotIdle)) begin
      return;
    end
    if (slot_held.table_id == TableClass) begin
      if (slot_held.op == SlotWrite) begin
        model_class[slot_held.epoch][int'(slot_held.index)] = slot_held_data[ClassEntryBits-1:0];
        total_writes++;
      end else begin
        if (frontend_pending) fail("class read issued while a read is pending");
        frontend_pending  = 1'b1;
        frontend_expect   = ReadBits'(model_class[slot_held.epoch][int'(slot_held.index)]);
        frontend_deadline = cycle + ReadDeadline;
      end
    end else if (slot_held.table_id == TableDefaultMask) begin
      if (slot_held.op == SlotWrite) begin
        model_default[slot_held.epoch] = slot_held_data[BankCount-1:0];
        total_writes++;
      end else begin
        if (frontend_pending) fail("mask read issued while a read is pending");
        frontend_pending  = 1'b1;
        frontend_expect   = ReadBits'(model_default[slot_held.epoch]);
        frontend_deadline = cycle + ReadDeadline;
      end
    end
  endfunction

  // Apply or expect a slot at the range table read point
  function automatic void range_read_point(ref pipe_entry_t e);
    bit field;
    if (e.valid) begin
      e.src_range = model_ranges(1'b0, e.epoch, e.key.src_port);
      e.dst_range = model_ranges(1'b1, e.epoch, e.key.dst_port);
    end
    if (!e.slot || (slot_held.op == SlotIdle)) begin
      return;
    end
    if (!(slot_held.table_id inside {TableSrcRange, TableDstRange})) begin
      return;
    end
    field = slot_held.table_id == TableDstRange;
    if (slot_held.op == SlotWrite) begin
      model_range[field][slot_held.epoch][int'(slot_held.index)] = slot_held_data[31:0];
      total_writes++;
    end else begin
      if (range_pending) fail("range read issued while a read is pending");
      range_pending  = 1'b1;
      range_expect   = ReadBits'(model_range[field][slot_held.epoch][int'(slot_held.index)]);
      range_deadline = cycle + ReadDeadline;
    end
  endfunction

  // Compare the side word mask and the range vectors with the model or a known answer
  function automatic void compare_bank_mask(string source, logic [BankCount-1:0] expected,
                                            pipe_entry_t e);
    if (side.bank_mask !== expected) begin
      fail($sformatf("bank_mask %h, %s %h (tag %h)", side.bank_mask, source, expected, e.key.tag));
    end
  endfunction

  function automatic void compare_ranges(string source, logic [RangeCount-1:0] src_expected,
                                         logic [RangeCount-1:0] dst_expected, pipe_entry_t e);
    if ((src_range !== src_expected) || (dst_range !== dst_expected)) begin
      fail($sformatf(
           "ranges %h %h, %s %h %h (ports %0d %0d)",
           src_range,
           dst_range,
           source,
           src_expected,
           dst_expected,
           e.key.src_port,
           e.key.dst_port
           ));
    end
  endfunction

  // Check read returns against the expected image
  function automatic void check_return(
      string unit_name, logic rd_valid, logic [ReadBits-1:0] rd_data, ref bit pending,
      input logic [ReadBits-1:0] expected, input int unsigned deadline);
    if (rd_valid) begin
      if (!pending) begin
        fail($sformatf("%s read return without a read", unit_name));
      end else if (rd_data !== expected) begin
        fail($sformatf("%s read data %0h, expected %0h", unit_name, rd_data[63:0], expected[63:0]));
      end
      pending = 1'b0;
      total_reads++;
    end else begin
      if (rd_data !== '0) begin
        fail($sformatf("%s read data not zero while idle", unit_name));
      end
      if (pending && (cycle > deadline)) begin
        fail($sformatf("%s read return missing", unit_name));
        pending = 1'b0;
      end
    end
  endfunction

  // Check outputs and step the model at the end of one cycle
  function automatic void monitor_cycle();
    pipe_entry_t entry;
    pipe_entry_t class_entry;
    pipe_entry_t range_entry;
    pipe_entry_t side_entry;
    bit accepted;
    result_t result;

    if (!rst_ni) begin
      if (key_ready || accept || slot_grant) fail("handshake active in reset");
      if (trie_req.ctl.valid || trie_req.ctl.slot || range_req.ctl.valid
          || range_req.ctl.slot || side.ctl.valid || side.ctl.slot) begin
        fail("pipeline word valid in reset");
      end
      if (frontend_rd_valid || range_rd_valid) fail("read return in reset");
      if ((src_range != '0) || (dst_range != '0)) fail("range vectors set in reset");
      model_reset();
      cycle++;
      return;
    end

    // Check admission against the credit and slot plan
    if (key_ready !== plan_ready) begin
      fail($sformatf("key_ready %b, expected %b", key_ready, plan_ready));
    end
    if (slot_grant !== prev_slot_req) begin
      fail($sformatf("slot_grant %b, expected %b", slot_grant, prev_slot_req));
    end
    accepted = key_valid && key_ready;
    if (accept !== accepted) fail("accept_o does not match the handshake");
    if (accepted && (accept_epoch !== epoch)) fail("accept_epoch_o is not epoch_i");

    // Record the word entering the pipeline
    entry       = '{default: '0};
    entry.valid = accepted;
    entry.slot  = slot_grant;
    entry.epoch = epoch;
    entry.key   = key;
    if (accepted && presented_directed) begin
      entry.check_mask   = directed_keys[0].check_mask;
      entry.known_mask   = directed_keys[0].mask;
      entry.check_ranges = directed_keys[0].check_ranges;
      entry.known_src    = directed_keys[0].src_range;
      entry.known_dst    = directed_keys[0].dst_range;
      void'(directed_keys.pop_front());
    end
    pipe[cycle%HistoryDepth] = entry;

    // Apply the table read points, lookups before the retire copy
    class_entry = pipe_at(AtTrie - 1);
    class_read_point(class_entry);
    if (cycle >= AtTrie - 1) pipe[(cycle-(AtTrie-1))%HistoryDepth] = class_entry;
    range_entry = pipe_at(AtRange);
    range_read_point(range_entry);
    if (cycle >= AtRange) pipe[(cycle-AtRange)%HistoryDepth] = range_entry;
    if (retire) begin
      for (int i = 0; i < ClassCount; i++) begin
        model_class[!epoch][i] = model_class[epoch][i];
      end
      model_default[!epoch] = model_default[epoch];
      for (int f = 0; f < 2; f++) begin
        for (int i = 0; i < RangeCount; i++) begin
          model_range[f][!epoch][i] = model_range[f][epoch][i];
        end
      end
      total_retires++;
    end

    // Check the trie request at offset 2
    entry = pipe_at(AtTrie);
    check_ctl("trie_req", trie_req.ctl, entry);
    if (entry.valid && ((trie_req.src_addr !== entry.key.src_addr)
                        || (trie_req.dst_addr !== entry.key.dst_addr))) begin
      fail("trie_req addresses differ from the key");
    end

    // Check the range request at offset 34
    check_ctl("range_req", range_req.ctl, range_entry);
    if (range_entry.valid && ((range_req.src_port !== range_entry.key.src_port)
                              || (range_req.dst_port !== range_entry.key.dst_port))) begin
      fail("range_req ports differ from the key");
    end

    // Check the side word and range vectors at offset 36
    side_entry = pipe_at(AtAssembly);
    check_ctl("side", side.ctl, side_entry);
    if (side_entry.valid) begin
      total_keys_checked++;
      if ((side.tag !== side_entry.key.tag) || (side.vrf !== side_entry.key.vrf)
          || (side.next_hdr !== side_entry.key.next_hdr)
          || (side.tcp_flags !== side_entry.key.tcp_flags)
          || (side.dscp !== side_entry.key.dscp) || (side.src_port !== side_entry.key.src_port)
          || (side.dst_port !== side_entry.key.dst_port)) begin
        fail($sformatf("side fields differ from the key (tag %h)", side_entry.key.tag));
      end
      compare_bank_mask("model", side_entry.bank_mask, side_entry);
      if (side_entry.check_mask) begin
        compare_bank_mask("known answer", side_entry.known_mask, side_entry);
      end
      compare_ranges("model", side_entry.src_range, side_entry.dst_range, side_entry);
      if (side_entry.check_ranges) begin
        compare_ranges("known answer", side_entry.known_src, side_entry.known_dst, side_entry);
      end
    end

    // Check read returns
    check_return("front end", frontend_rd_valid, ReadBits'(frontend_rd_data), frontend_pending,
                 frontend_expect, frontend_deadline);
    check_return("range", range_rd_valid, ReadBits'(range_rd_data), range_pending, range_expect,
                 range_deadline);

    // Track credits and the result sink
    if (accepted) begin
      result.due   = cycle + Latency;
      result.epoch = epoch;
      sink.push_back(result);
      outstanding++;
      in_flight[epoch]++;
      total_accepts++;
    end
    if (credit_return) begin
      result = sink.pop_front();
      outstanding--;
      in_flight[result.epoch]--;
    end
    if (outstanding > int'(CreditLimit)) begin
      fail($sformatf("%0d keys outstanding, more than the result queue", outstanding));
    end
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    plan_ready    = enable && !slot_req && (outstanding < int'(CreditLimit));
    prev_slot_req = slot_req;

    // Count the throughput window
    window_cycles++;
    if (accepted) window_accepts++;
    if (slot_grant) window_grants++;
    cycle++;
  endfunction

  // Drive at the falling edge and check just before the rising edge
  initial begin
    forever begin
      @(negedge clk);
      drive_cycle();
      #(HalfPeriod - 1);
      monitor_cycle();
    end
  end

  // Test steps
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_engine();
    do begin
      @(posedge clk);
    end while ((engine_cmds.size() > 0) || (hold_count > 0) || draining || flip_next);
  endtask

  task automatic wait_keys();
    do begin
      @(posedge clk);
    end while (directed_keys.size() > 0);
    wait_cycles(AtAssembly + 4);
  endtask

  task automatic open_window();
    @(negedge clk);
    window_cycles  = 0;
    window_accepts = 0;
    window_grants  = 0;
  endtask

  task automatic apply_reset(int unsigned cycles, int unsigned delay);
    int unsigned choice;

    // Assert reset away from both edges and the sampling point
    choice = draw(4);
    case (choice)
      0: #1;
      1: #3;
      2: #6;
      default: #8;
    endcase
    enable_delay = delay;
    rst_ni = 1'b0;
    wait_cycles(cycles);
    #2;
    rst_ni = 1'b1;
  endtask

  function automatic void push_slot(cay_slot_op_e op, cay_table_e table_id, int unsigned index,
                                    slot_data_t data, bit fixed_epoch, bit copy);
    engine_cmd_t cmd;
    cmd.kind        = CmdSlot;
    cmd.op          = op;
    cmd.table_id    = table_id;
    cmd.index       = index;
    cmd.data        = data;
    cmd.fixed_epoch = fixed_epoch;
    cmd.current     = 1'b0;
    cmd.epoch       = copy;
    engine_cmds.push_back(cmd);
  endfunction

  function automatic void push_flip();
    engine_cmd_t cmd;
    cmd.kind = CmdFlip;
    engine_cmds.push_back(cmd);
  endfunction

  // Write the next-epoch copy with junk in the unused data bits
  function automatic void write_class(int unsigned index, logic valid, logic [9:0] vrf_value,
                                      logic [9:0] vrf_care, logic [7:0] nh_value,
                                      logic [7:0] nh_care, logic [15:0] mask);
    slot_data_t data;
    cay_class_entry_t e;
    e.valid = valid;
    e.bank_mask = mask;
    e.next_hdr_care = nh_care;
    e.next_hdr_value = nh_value;
    e.vrf_care = vrf_care;
    e.vrf_value = vrf_value;
    data = random_wide();
    data[ClassEntryBits-1:0] = e;
    push_slot(SlotWrite, TableClass, index, data, 1'b0, 1'b0);
  endfunction

  function automatic void write_default(logic [15:0] mask);
    slot_data_t data;
    data = random_wide();
    data[BankCount-1:0] = mask;
    push_slot(SlotWrite, TableDefaultMask, 0, data, 1'b0, 1'b0);
  endfunction

  function automatic void write_range(bit dst, int unsigned index, logic [15:0] lo,
                                      logic [15:0] hi);
    slot_data_t data;
    data = random_wide();
    data[31:0] = {hi, lo};
    push_slot(SlotWrite, dst ? TableDstRange : TableSrcRange, index, data, 1'b0, 1'b0);
  endfunction

  // Read every front end and range entry of both copies
  function automatic void read_all();
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < ClassCount; i++) begin
        push_slot(SlotRead, TableClass, i, random_wide(), 1'b1, 1'(c));
      end
      push_slot(SlotRead, TableDefaultMask, 0, random_wide(), 1'b1, 1'(c));
      for (int i = 0; i < RangeCount; i++) begin
        push_slot(SlotRead, TableSrcRange, i, random_wide(), 1'b1, 1'(c));
        push_slot(SlotRead, TableDstRange, i, random_wide(), 1'b1, 1'(c));
      end
    end
  endfunction

  function automatic void send_key(logic [9:0] vrf, logic [7:0] nh, logic [15:0] src_port,
                                   logic [15:0] dst_port, bit check_mask, logic [15:0] mask,
                                   bit check_ranges, logic [7:0] src_vector);
    directed_key_t d;
    d.key          = random_key();
    d.key.vrf      = vrf;
    d.key.next_hdr = nh;
    d.key.src_port = src_port;
    d.key.dst_port = dst_port;
    d.check_mask   = check_mask;
    d.mask         = mask;
    d.check_ranges = check_ranges;
    d.src_range    = src_vector;
    d.dst_range    = 8'h00;
    directed_keys.push_back(d);
  endfunction

  // Class keys and their answers under the programmed table
  localparam int unsigned ClassProbes = 7;
  localparam logic [9:0] ProbeVrf[ClassProbes] = '{
      10'h005,
      10'h005,
      10'h155,
      10'h255,
      10'h155,
      10'h105,
      10'h005
  };
  localparam logic [7:0] ProbeNextHdr[ClassProbes] = '{
      8'd6,
      8'd17,
      8'd17,
      8'd17,
      8'd6,
      8'h11,
      8'h11
  };
  localparam logic [15:0] ProbeMask[ClassProbes] = '{
      16'h0004,
      16'h0020,
      16'h0200,
      16'h00F0,
      16'h00F0,
      16'h0200,
      16'h0020
  };

  // Range edges, mirrored in the destination table
  localparam logic [15:0] RangeLo[RangeCount] = '{
      16'd0,
      16'd65535,
      16'd0,
      16'd100,
      16'd80,
      16'd0,
      16'd1024,
      16'd443
  };
  localparam logic [15:0] RangeHi[RangeCount] = '{
      16'd0,
      16'd65535,
      16'd65535,
      16'd50,
      16'd80,
      16'd1023,
      16'd65535,
      16'd8080
  };

  // Range edge ports and their source vectors under the programmed ranges
  localparam int unsigned RangeProbes = 14;
  localparam logic [15:0] ProbePort[RangeProbes] = '{
      16'd0,
      16'd1,
      16'd50,
      16'd75,
      16'd79,
      16'd80,
      16'd81,
      16'd443,
      16'd1023,
      16'd1024,
      16'd8080,
      16'd8081,
      16'd65534,
      16'd65535
  };
  localparam logic [7:0] ProbeVector[RangeProbes] = '{
      8'h25,
      8'h24,
      8'h24,
      8'h24,
      8'h24,
      8'h34,
      8'h24,
      8'hA4,
      8'hA4,
      8'hC4,
      8'hC4,
      8'h44,
      8'h44,
      8'h46
  };

  task automatic probe_classes(bit use_table);
    for (int i = 0; i < ClassProbes; i++) begin
      send_key(ProbeVrf[i], ProbeNextHdr[i], 16'd7, 16'd7, 1'b1,
               use_table ? ProbeMask[i] : 16'hFFFF, 1'b0, 8'h00);
    end
  endtask

  task automatic probe_ranges(bit use_table);
    for (int i = 0; i < RangeProbes; i++) begin
      directed_key_t d;
      send_key(10'h3FF, 8'd99, ProbePort[i], ProbePort[i], 1'b0, 16'h0, 1'b1, 8'h00);
      d = directed_keys.pop_back();
      if (use_table) begin
        d.src_range = ProbeVector[i];
        d.dst_range = reverse_bits(ProbeVector[i]);
      end else begin
        d.src_range = (ProbePort[i] == 16'd0) ? 8'hFF : 8'h00;
        d.dst_range = d.src_range;
      end
      directed_keys.push_back(d);
    end
  endtask

  // Send known-answer keys for the reset values or for the programmed tables
  task automatic probe_tables(bit use_table);
    probe_classes(use_table);
    probe_ranges(use_table);
    wait_keys();
  endtask

  // Probe the tables, then read every entry of both copies
  task automatic probe_and_read_back(bit use_table);
    probe_tables(use_table);
    read_all();
    wait_engine();
  endtask

  task automatic check_window(string name, bit with_slots);
    real rate;
    rate = real'(window_accepts) / real'(window_cycles);
    $display("  %s: %0d keys in %0d cycles with %0d slots, %0.4f keys per cycle", name,
             window_accepts, window_cycles, window_grants, rate);
    if (!with_slots && (window_accepts != window_cycles)) begin
      fail($sformatf("%s: throughput below one key per cycle", name));
    end
    if (with_slots && ((window_accepts + window_grants != window_cycles) || (rate < 0.98))) begin
      fail($sformatf("%s: keys lost beyond the update slots", name));
    end
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end else begin
      seed = 1;
      void'($urandom(seed));
    end
    $display("cay_frontend_tb: seed %0d", seed);

    // Start in reset with keys offered; give reset an edge, because an
    // asynchronous reset that starts low never fires in simulation
    rst_ni = 1'b1;
    #1;
    rst_ni        = 1'b0;
    key_valid     = 1'b0;
    key           = '0;
    enable        = 1'b0;
    epoch         = 1'b0;
    slot_req      = 1'b0;
    slot_load     = 1'b0;
    slot_ctl      = '0;
    slot_data     = '0;
    credit_return = 1'b0;
    retire        = 1'b0;
    model_reset();
    enable_delay = 3;
    wait_cycles(4);
    #2;
    rst_ni = 1'b1;

    // Check reset values
    $display("[1] reset values: default mask all ones, ranges lo = hi = 0");
    wait_cycles(8);
    probe_and_read_back(1'b0);

    // Program class table and ranges in the next copy
    $display("[2] class priority, ternary match and range edges across a flip");
    write_class(0, 1'b0, 10'h000, 10'h000, 8'h00, 8'h00, 16'h0001);
    write_class(2, 1'b1, 10'h005, 10'h3FF, 8'd6, 8'hFF, 16'h0004);
    write_class(5, 1'b1, 10'h005, 10'h3FF, 8'h00, 8'h00, 16'h0020);
    write_class(9, 1'b1, 10'h100, 10'h300, 8'h11, 8'hFF, 16'h0200);
    write_default(16'h00F0);
    for (int i = 0; i < RangeCount; i++) begin
      write_range(0, i, RangeLo[i], RangeHi[i]);
      write_range(1, RangeCount - 1 - i, RangeLo[i], RangeHi[i]);
    end
    wait_engine();

    // Check that keys of the current epoch still see the reset copy
    probe_and_read_back(1'b0);

    // Flip, then check that keys see the written copy
    push_flip();
    wait_engine();
    probe_and_read_back(1'b1);

    // Change the next copy, then flip back and forth
    $display("[3] double buffer: write next copy, read both, flip and retire");
    write_class(1, 1'b1, 10'h000, 10'h000, 8'h00, 8'h00, 16'h8000);
    write_range(1, 3, 16'd7, 16'd7);
    wait_engine();
    probe_and_read_back(1'b1);

    // Check that the catch-all entry wins after the flip and again after the retire copy
    for (int round = 0; round < 2; round++) begin
      push_flip();
      wait_engine();
      for (int i = 0; i < ClassProbes; i++) begin
        send_key(ProbeVrf[i], ProbeNextHdr[i], 16'd7, 16'd80, 1'b1, 16'h8000, 1'b0, 8'h00);
      end
      wait_keys();
      read_all();
      wait_engine();
    end

    // Remove it again
    write_class(1, 1'b0, 10'h000, 10'h000, 8'h00, 8'h00, 16'h8000);
    push_flip();
    wait_engine();
    probe_classes(1'b1);
    wait_keys();

    // Measure full rate with no slots
    $display("[4] throughput with no updates and the sink ready");
    key_rate   = 100;
    stall_rate = 0;
    wait_cycles(200);
    open_window();
    wait_cycles(MeasureCycles);
    check_window("no updates", 1'b0);

    // Measure full rate with one slot every 64 cycles
    $display("[5] throughput with one update slot every %0d cycles", SlotPeriod);
    open_window();
    for (int i = 0; i < SlotPeriods; i++) begin
      if (i % 2 == 0) begin
        push_slot(SlotWrite, TableRule, $urandom_range(0, RuleCount - 1), random_wide(), 1'b0,
                  1'b0);
      end else begin
        write_class(15, 1'b0, 10'h0, 10'h0, 8'h0, 8'h0, 16'h0);
      end
      wait_cycles(SlotPeriod);
    end
    check_window("one slot per 64 cycles", 1'b1);
    $display("  most keys outstanding: %0d", max_outstanding);

    // Run random traffic, updates, flips and sink stalls
    $display("[6] random keys, slots, flips and sink stalls for %0d cycles", RandomCycles);
    key_rate = 75;
    stall_rate = 40;
    slot_rate = 60;
    flip_rate = 30;
    current_write_rate = 10;
    for (int i = 0; i < RandomCycles / 2000; i++) begin
      wait_cycles(2000);
      stall_rate = (i % 3 == 2) ? 90 : $urandom_range(0, 50);
      key_rate   = $urandom_range(40, 100);
      $display("  cycle %0d: %0d keys checked, %0d writes, %0d reads, %0d retires", cycle,
               total_keys_checked, total_writes, total_reads, total_retires);
    end

    // Send closely spaced idle markers
    $display("[7] dense slot markers for %0d cycles", DenseCycles);
    slot_rate = 0;
    flip_rate = 0;
    wait_engine();
    dense_slots = 1'b1;
    stall_rate = 10;
    key_rate = 100;
    wait_cycles(DenseCycles);
    dense_slots = 1'b0;

    // Reset in mid-traffic, then offer traffic from the first cycle
    $display("[8] reset in mid-traffic, %0d rounds", ResetRounds);
    slot_rate  = 60;
    flip_rate  = 30;
    stall_rate = 20;
    key_rate   = 90;
    for (int i = 0; i < ResetRounds; i++) begin
      wait_cycles($urandom_range(100, 400));
      engine_cmds.delete();
      directed_keys.delete();
      apply_reset($urandom_range(2, 5), (i % 2 == 0) ? 0 : $urandom_range(1, 6));
      if (i % 3 == 0) begin
        // Load a slot in the first cycle after reset
        push_slot(SlotRead, TableDefaultMask, 0, random_wide(), 1'b1, 1'b1);
      end
      if (i == ResetRounds - 1) begin
        slot_rate = 0;
        flip_rate = 0;
        key_rate  = 0;
        wait_engine();
        probe_tables(1'b0);
      end
      $display("  reset round %0d done at cycle %0d", i, cycle);
    end

    wait_cycles(AtAssembly + 8);
    $display(
        "Summary: %0d keys accepted, %0d checked at offset %0d, %0d writes, %0d reads, %0d retires",
        total_accepts, total_keys_checked, AtAssembly, total_writes, total_reads, total_retires);
    $display("Most keys outstanding: %0d of %0d credits", max_outstanding, CreditLimit);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(TimeLimit);
    $display("Time limit reached at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

endmodule
