// Interface specification checks

  // Port monitor state
  bit spec_watch = 1'b0;
  bit spec_credit_check = 1'b0;
  longint unsigned spec_ready_low[$];
  longint unsigned spec_outstanding = 0;
  longint unsigned spec_outstanding_max = 0;
  longint unsigned spec_credit_cycles = 0;
  longint unsigned spec_credit_errors = 0;
  longint unsigned spec_credit_returns = 0;
  longint unsigned spec_credit_reused = 0;
  bit spec_credit_due = 1'b0;

  // Keys in flight for BANKS
  typedef struct {
    cay_key_t    key;
    cay_rule_set sets[2];
  } spec_flight_t;

  spec_flight_t spec_flight[$];
  longint unsigned spec_lookups = 0;
  longint unsigned spec_banks = 0;

  localparam logic [BankCount-1:0] SpecBanksPresent = BankCount'((64'(1) << Banks) - 1);

  always @(posedge clk) begin : spec_monitor
    if (!rst_n) begin
      spec_outstanding = 0;
      spec_credit_due = 1'b0;
      spec_flight.delete();
    end else begin
      automatic bit key_fire = key_valid && key_ready;
      automatic bit result_fire = result_valid && result_ready;

      // Check key_ready_o against the credits
      if (spec_credit_check) begin
        automatic bit credit = spec_outstanding < ResultQueueDepth;
        spec_credit_cycles++;
        if (key_ready != credit) begin
          spec_credit_errors++;
          if (spec_credit_errors <= 5)
            fail($sformatf("key_ready_o %0b with %0d keys outstanding", key_ready,
                           spec_outstanding));
        end
        if (spec_credit_due && key_fire) spec_credit_reused++;
      end
      spec_credit_due = 1'b0;

      // Record cycles without key_ready_o
      if (spec_watch && !key_ready) spec_ready_low.push_back(cycle);

      // Count outstanding keys
      if (result_fire && spec_outstanding == ResultQueueDepth) begin
        spec_credit_returns++;
        spec_credit_due = 1'b1;
      end
      spec_outstanding = spec_outstanding + 64'(key_fire) - 64'(result_fire);
      if (spec_outstanding > spec_outstanding_max) spec_outstanding_max = spec_outstanding;
      if (spec_outstanding > ResultQueueDepth)
        fail($sformatf("%0d keys outstanding, above the %0d-entry result queue", spec_outstanding,
                       ResultQueueDepth));

      // Add the banks of each result
      if (key_fire) begin
        automatic spec_flight_t entry;
        entry.key = key;
        entry.sets[0] = sb_set[0];
        entry.sets[1] = sb_set[1];
        spec_flight.push_back(entry);
      end
      if (result_fire && spec_flight.size() > 0) begin
        automatic spec_flight_t entry = spec_flight.pop_front();
        spec_lookups++;
        spec_banks += $countones(entry.sets[result.epoch].bank_mask(entry.key) & SpecBanksPresent);
      end
    end
  end

  // LOOKUPS and BANKS against the keys
  task automatic spec_counts_mark(output logic [31:0] lookups, output logic [31:0] banks,
                                  output longint unsigned keys, output longint unsigned sum);
    reg_read(RegLookups, lookups);
    reg_read(RegBanks, banks);
    keys = spec_lookups;
    sum  = spec_banks;
  endtask

  task automatic spec_counts_check(logic [31:0] lookups, logic [31:0] banks,
                                   longint unsigned keys, longint unsigned sum, string what);
    logic [31:0] lookups_now;
    logic [31:0] banks_now;
    reg_read(RegLookups, lookups_now);
    reg_read(RegBanks, banks_now);
    note($sformatf("%s: LOOKUPS +%0d, BANKS +%0d, expected +%0d and +%0d", what,
                   lookups_now - lookups, banks_now - banks, spec_lookups - keys,
                   spec_banks - sum));
    check(lookups_now - lookups == 32'(spec_lookups - keys),
          $sformatf("%s: LOOKUPS moved by %0d for %0d keys", what, lookups_now - lookups,
                    spec_lookups - keys));
    check(banks_now - banks == 32'(spec_banks - sum),
          $sformatf("%s: BANKS moved by %0d, expected %0d", what, banks_now - banks,
                    spec_banks - sum));
  endtask

  // Compare a READ with an image
  task automatic spec_expect_entry(cay_table_e table_id, int unsigned index,
                                   logic [StagingBits-1:0] expected, int unsigned words,
                                   string what);
    logic [StagingBits-1:0] value;
    table_read(table_id, index, words, value);
    for (int unsigned k = 0; k < words; k++)
      check(value[32*k+:32] == expected[32*k+:32],
            $sformatf("%s: table %0d index %0d word %0d reads 0x%08h, expected 0x%08h", what,
                      table_id, index, k, value[32*k+:32], expected[32*k+:32]));
  endtask

  // Key with random fields
  function automatic cay_key_t spec_key(bit [9:0] vrf, bit [7:0] next_hdr);
    cay_key_t k;
    k.tag = '0;
    k.vrf = vrf;
    k.src_addr = random128();
    k.dst_addr = random128();
    k.next_hdr = next_hdr;
    k.src_port = 16'($urandom());
    k.dst_port = 16'($urandom());
    k.tcp_flags = 8'($urandom());
    k.dscp = 6'($urandom());
    return k;
  endfunction

  // Result-queue credits
  task automatic test_spec_credits();
    longint unsigned start_keys;
    longint unsigned returns_before;
    longint unsigned reused_before;
    int unsigned pulses = 24;
    int unsigned percents[3] = '{50, 10, 90};

    wait_ready();
    source_rules.delete();
    source_random_percent = 100;
    source_gap_percent = 0;

    // Fill the credits under a stall
    note("sink stalled from an empty pipeline, a key offered in every cycle");
    sink_ready_percent = 100;
    sink_stall = 1'b1;
    wait_cycles(4);
    start_keys = keys_accepted;
    spec_credit_check = 1'b1;
    source_on = 1'b1;
    wait_cycles(Latency + 300);
    note($sformatf("%0d keys accepted under the stall, %0d outstanding", keys_accepted - start_keys,
                   spec_outstanding));
    check(keys_accepted - start_keys == ResultQueueDepth,
          $sformatf("%0d keys accepted under a stalled sink, expected %0d",
                    keys_accepted - start_keys, ResultQueueDepth));
    check(!key_ready, "key_ready_o high with every credit used");

    // Return one credit at a time
    note($sformatf("%0d single result handshakes, each followed by a key", pulses));
    returns_before = spec_credit_returns;
    reused_before = spec_credit_reused;
    for (int unsigned n = 0; n < pulses; n++) begin
      @(negedge clk);
      sink_stall = 1'b0;
      @(negedge clk);
      sink_stall = 1'b1;
      wait_cycles(2 + n % 6);
    end
    wait_cycles(4);
    note($sformatf("%0d credits returned with none left, %0d used in the next cycle",
                   spec_credit_returns - returns_before, spec_credit_reused - reused_before));
    check(spec_credit_returns - returns_before == pulses,
          $sformatf("%0d result handshakes with every credit used, expected %0d",
                    spec_credit_returns - returns_before, pulses));
    check(spec_credit_reused - reused_before == pulses,
          $sformatf("%0d of %0d returned credits used in the next cycle",
                    spec_credit_reused - reused_before, pulses));
    check(spec_outstanding == ResultQueueDepth,
          $sformatf("%0d keys outstanding after the pulses", spec_outstanding));

    // Free the sink with the queue full
    note("sink ready in every cycle with the result queue full");
    sink_stall = 1'b0;
    wait_cycles(4);
    measure_window(2000);
    note($sformatf("%0d keys in %0d cycles with the sink ready", window_keys, window_cycles));
    check(window_keys == window_cycles, "a key was refused with the sink ready in every cycle");

    // Run random sinks
    foreach (percents[i]) begin
      sink_ready_percent = percents[i];
      note($sformatf("sink ready in %0d%% of cycles", percents[i]));
      wait_cycles(4000);
    end
    source_on = 1'b0;
    sink_ready_percent = 100;
    stop_source();
    wait_results();
    spec_credit_check = 1'b0;
    note($sformatf("credit rule checked in %0d cycles, %0d disagreements, at most %0d outstanding",
                   spec_credit_cycles, spec_credit_errors, spec_outstanding_max));
    check(spec_outstanding_max == ResultQueueDepth, "the result queue was never full");
  endtask

  // Watch one command for its slot
  task automatic spec_slot_probe(cay_axi_write_t ahead[$], logic [11:0] addr, logic [31:0] word,
                                 string what, bit expect_slot);
    int unsigned id;
    longint unsigned taken;
    string seen = "";
    stream(ahead);
    wait_engine_idle();
    wait_cycles(8);
    spec_ready_low.delete();
    spec_watch = 1'b1;
    write_at(cycle + 3, addr, word, id);
    taken = write_taken_cycle[id];
    wait_cycles(2 * Latency + 40);
    spec_watch = 1'b0;
    foreach (spec_ready_low[i]) seen = {seen, $sformatf(" c+%0d", spec_ready_low[i] - taken)};
    note($sformatf("%s accepted in cycle c, executed in c+%0d: key_ready_o low in%s", what,
                   write_exec_cycle.exists(id) ? write_exec_cycle[id] - taken : 0,
                   spec_ready_low.size() == 0 ? " no cycle" : seen));
    if (expect_slot)
      check(spec_ready_low.size() == 1 && spec_ready_low[0] == taken + 5,
            $sformatf("%s: key_ready_o low in%s, expected one slot in cycle c+5", what,
                      spec_ready_low.size() == 0 ? " no cycle" : seen));
    else
      check(spec_ready_low.size() == 0,
            $sformatf("%s: key_ready_o low in%s, expected no slot", what, seen));
  endtask

  // Slot timing
  task automatic test_spec_slot_timing();
    cay_axi_write_t q[$];
    cay_axi_write_t none[$];
    logic [StagingBits-1:0] readback;
    logic [63:0] actions[4];
    logic [31:0] value;
    int unsigned slot_commands;
    int unsigned errors_before;
    longint unsigned spacing_min;
    longint unsigned spacing_max;
    bit moved;

    // Check the window's timing too, which places a late slot behind the FIFO push
    axi_exact = 1'b1;
    wait_ready();
    source_rules.delete();
    source_random_percent = 100;
    source_gap_percent = 0;
    sink_ready_percent = 100;
    source_on = 1'b1;
    wait_cycles(100);

    // Probe the slot commands
    note("one slot per WRITE and READ, in cycle c+5 from an idle engine");
    q.delete();
    push_write(q, TableAction, 30, StagingBits'(64'h5107_0000_0000_0030), ActionImageBits);
    void'(q.pop_back());
    spec_slot_probe(q, RegCmd, cmd_word(OpWrite, TableAction, 30, 1'b0), "WRITE of ACTION", 1'b1);
    spec_slot_probe(none, RegCmd, cmd_word(OpRead, TableAction, 30, 1'b0), "READ of ACTION", 1'b1);
    reg_read(RegReadbackBase, value);
    check(value == 32'h0000_0030, $sformatf("READBACK 0 0x%08h after the READ", value));
    spec_slot_probe(none, RegCmd, cmd_word(OpWrite, TableRuleValid, 31, 1'b0),
                    "WRITE of RULE_VALID", 1'b1);
    spec_slot_probe(none, RegCmd, cmd_word(OpRead, TableDefaultMask, 0, 1'b0),
                    "READ of DEFAULT_MASK", 1'b1);
    if (CountersEn)
      spec_slot_probe(none, RegCmd, cmd_word(OpRead, TableCounter, 30, 1'b1),
                      "READ-clear of COUNTER", 1'b1);

    // Probe commands without a slot
    note("no slot for DATA, FLIP and discarded commands");
    spec_slot_probe(none, RegDataBase, 32'h1234_5678, "DATA 0 alone", 1'b0);
    spec_ready_low.delete();
    spec_watch = 1'b1;
    for (int unsigned k = 0; k < StagingWords; k++) reg_write(RegDataBase + 12'(4 * k), $urandom());
    wait_cycles(Latency);
    spec_watch = 1'b0;
    check(spec_ready_low.size() == 0,
          $sformatf("key_ready_o low in %0d cycles around 33 DATA writes", spec_ready_low.size()));
    spec_slot_probe(none, RegCmd, cmd_word(OpFlip, TableClass, 0, 1'b0), "FLIP", 1'b0);
    wait_flip(moved);
    wait_engine_idle();
    spec_slot_probe(none, RegCmd, raw_cmd_word(5, TableAction, 30), "invalid opcode", 1'b0);
    spec_slot_probe(none, RegCmd, cmd_word(OpWrite, TableAction, 30, 1'b0),
                    "WRITE behind the error", 1'b0);
    expect_status(32'hA, "invalid opcode, then a WRITE");
    spec_slot_probe(none, RegCmd, cmd_word(OpWrite, TableAction, RuleCount, 1'b0),
                    "WRITE out of range", 1'b0);
    expect_status(32'h4, "WRITE of ACTION 2048");
    spec_slot_probe(none, RegCmd, raw_cmd_word(OpRead, TableRule, 0), "READ of RULE", 1'b0);
    expect_status(32'h2, "READ of RULE");

    // Push slot commands back to back
    note("four WRITEs and two READs pushed back to back");
    q.delete();
    foreach (actions[i]) begin
      actions[i] = {$urandom(), $urandom()};
      push_write(q, TableAction, 40 + i, StagingBits'(actions[i]), ActionImageBits);
    end
    push_read(q, TableAction, 41, 1'b0);
    push_read(q, TableAction, 43, 1'b0);
    slot_commands = count_slots(q);
    wait_engine_idle();
    spec_ready_low.delete();
    spec_watch = 1'b1;
    errors_before = write_slverr_count;
    stream_blind(q);
    wait_writes_idle();
    wait_engine_idle();
    wait_cycles(Latency);
    spec_watch = 1'b0;
    spacing_min = '1;
    spacing_max = 0;
    for (int unsigned i = 1; i < spec_ready_low.size(); i++) begin
      longint unsigned spacing = spec_ready_low[i] - spec_ready_low[i-1];
      if (spacing < spacing_min) spacing_min = spacing;
      if (spacing > spacing_max) spacing_max = spacing;
    end
    note($sformatf("%0d cycles without key_ready_o for %0d slot commands, %0d to %0d cycles apart",
                   spec_ready_low.size(), slot_commands, spacing_min, spacing_max));
    check(spec_ready_low.size() == slot_commands,
          $sformatf("key_ready_o low in %0d cycles for %0d WRITE and READ commands",
                    spec_ready_low.size(), slot_commands));
    check(spec_ready_low.size() < 2 || spacing_min >= SlotHoldCycles,
          $sformatf("slots %0d cycles apart, the engine holds a slot for %0d", spacing_min,
                    SlotHoldCycles));
    check(write_slverr_count == errors_before, "a push answered SLVERR");
    reg_read(RegReadbackBase, value);
    check(value == actions[3][31:0], $sformatf("READBACK 0 0x%08h after the last READ", value));
    foreach (actions[i]) begin
      table_read(TableAction, 40 + i, 2, readback);
      check(readback[63:0] == actions[i],
            $sformatf("action %0d holds 0x%016h, expected 0x%016h", 40 + i, readback[63:0],
                      actions[i]));
    end

    stop_source();
    wait_results();
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h at the end", value));
    note($sformatf("%0d cycle-exact window checks", axi_exact_checks));
  endtask

  // Class entry image
  function automatic cay_class_entry_t spec_class(bit valid, bit [9:0] vrf_care, bit [9:0] vrf,
                                                  bit [7:0] nh_care, bit [7:0] nh,
                                                  logic [BankCount-1:0] mask);
    cay_class_entry_t c;
    c.valid = valid;
    c.bank_mask = mask;
    c.next_hdr_care = nh_care;
    c.next_hdr_value = nh & nh_care;
    c.vrf_care = vrf_care;
    c.vrf_value = vrf & vrf_care;
    return c;
  endfunction

  function automatic cay_raw_rule spec_rule(bit [9:0] vrf_care, bit [9:0] vrf, bit [7:0] nh_care,
                                            bit [7:0] nh, bit [63:0] action);
    cay_raw_rule r = any_rule(action);
    r.vrf_mask = vrf_care;
    r.vrf_value = vrf & vrf_care;
    r.next_hdr_mask = nh_care;
    r.next_hdr_value = nh & nh_care;
    return r;
  endfunction

  // Keys over the test classes
  function automatic cay_key_t spec_class_key();
    case ($urandom_range(9))
      0: return spec_key(10'd5, 8'd17);
      1: return spec_key(10'd5, 8'd6);
      2: return spec_key(10'd5, 8'($urandom()));
      3: return spec_key(10'd6, 8'($urandom()));
      4: return spec_key(10'h070 | 10'($urandom_range(15)), 8'h10 | 8'($urandom_range(15)));
      5: return spec_key(10'h070 | 10'($urandom_range(15)), 8'($urandom_range(32, 255)));
      6: return spec_key(10'd7, 8'($urandom()));
      7: return spec_key(10'd1, 8'($urandom()));
      default: return spec_key(10'($urandom()), 8'($urandom()));
    endcase
  endfunction

  // Feed class keys
  bit spec_feed_on = 1'b0;

  task automatic spec_feed();
    while (spec_feed_on) begin
      if (key_script.size() < 4) begin
        if ($urandom_range(99) < 80) key_script.push_back(spec_class_key());
      end
      @(posedge clk);
    end
  endtask

  task automatic spec_class_writes(ref cay_axi_write_t q[$], input cay_rule_set set);
    foreach (set.classes[k])
      push_write(q, TableClass, k, StagingBits'(set.classes[k]), ClassImageBits);
    push_write(q, TableDefaultMask, 0, StagingBits'(set.default_mask), MaskImageBits);
  endtask

  // Class table, banks and counts
  task automatic test_spec_classes();
    cay_rule_set first;
    cay_rule_set second;
    cay_axi_write_t q[$];
    logic [31:0] lookups;
    logic [31:0] banks;
    longint unsigned keys;
    longint unsigned sum;
    int unsigned rule_index[6] = '{7, 131, 265, 384, 513, 1026};
    string names[6] = '{"catch-all in bank 0", "VRF 5 next header 17 in bank 1",
                        "VRF 5 in bank 2", "catch-all in bank 3", "VRF 0x7x in bank 4",
                        "catch-all in bank 8"};

    wait_ready();

    // Place rules in six banks
    first = empty_set(64'hDEF0_0000_0000_0001);
    first.rules[7] = spec_rule(10'h000, 10'd0, 8'h00, 8'd0, 64'hA000_0000_0000_0007);
    first.rules[131] = spec_rule(10'h3FF, 10'd5, 8'hFF, 8'd17, 64'hB000_0000_0000_0083);
    first.rules[265] = spec_rule(10'h3FF, 10'd5, 8'h00, 8'd0, 64'hC000_0000_0000_0109);
    first.rules[384] = spec_rule(10'h000, 10'd0, 8'h00, 8'd0, 64'hD000_0000_0000_0180);
    first.rules[513] = spec_rule(10'h3F0, 10'h070, 8'h00, 8'd0, 64'hE000_0000_0000_0201);
    first.rules[1026] = spec_rule(10'h000, 10'd0, 8'h00, 8'd0, 64'hF000_0000_0000_0402);

    // Add invalid, shadowed and zero-mask entries
    first.classes_on = 1'b1;
    first.classes[0] = spec_class(1'b0, 10'h000, 10'd0, 8'h00, 8'd0, 16'h0001);
    first.classes[2] = spec_class(1'b1, 10'h3FF, 10'd5, 8'h00, 8'd0, 16'h0006);
    first.classes[4] = spec_class(1'b1, 10'h3FF, 10'd5, 8'hFF, 8'd6, 16'h0001);
    first.classes[6] = spec_class(1'b1, 10'h3FF, 10'd6, 8'h00, 8'd0, 16'h0000);
    first.classes[9] = spec_class(1'b1, 10'h3F0, 10'h070, 8'hF0, 8'h10, 16'h00F0);
    first.classes[15] = spec_class(1'b1, 10'h3FF, 10'd7, 8'h00, 8'd0, 16'hFFFF);
    first.default_mask = 16'h0308;

    note("class table with an invalid entry, a shadowed entry, a zero mask and a default mask");
    q.delete();
    push_write(q, TableDefaultAction, 0, StagingBits'(first.default_action), ActionImageBits);
    foreach (rule_index[i]) begin
      cay_raw_rule r = first.rules[rule_index[i]];
      push_write(q, TableAction, rule_index[i], StagingBits'(r.action), ActionImageBits);
      push_write(q, TableRule, rule_index[i], rule_image(r, 1'b1), RuleImageBits);
    end
    spec_class_writes(q, first);
    run_update(q, no_writes, first);

    // Classify and count the banks
    spec_counts_mark(lookups, banks, keys, sum);
    sink_ready_percent = 70;
    spec_feed_on = 1'b1;
    fork
      spec_feed();
    join_none
    wait_cycles(6000);
    spec_feed_on = 1'b0;
    wait_results();
    spec_counts_check(lookups, banks, keys, sum, "first class table");
    foreach (rule_index[i])
      note($sformatf("rule %0d (%s): %0d hits", rule_index[i], names[i], rule_hits[rule_index[i]]));
    check(rule_hits[7] > 0 && rule_hits[131] > 0 && rule_hits[265] > 0 && rule_hits[384] > 0 &&
          rule_hits[513] > 0, "a rule that an enabled bank holds never won");
    check(rule_hits[1026] == 0, "the catch-all in bank 8 won behind bank 3");

    // Change the classes under traffic
    second = first.clone();
    second.classes[2].bank_mask = 16'h0001;
    second.classes[6].valid = 1'b0;
    second.classes[9].next_hdr_care = 8'h00;
    second.classes[9].next_hdr_value = 8'h00;
    second.classes[15].bank_mask = 16'h0000;
    second.classes[1] = spec_class(1'b1, 10'h3FF, 10'd1, 8'h00, 8'd0, 16'h0100);
    second.default_mask = 16'h0002;
    second.default_action = 64'hDEF0_0000_0000_0002;
    note("second class table written and flipped under traffic");
    foreach (rule_hits[i]) rule_hits[i] = 0;
    spec_counts_mark(lookups, banks, keys, sum);
    spec_feed_on = 1'b1;
    fork
      spec_feed();
    join_none
    wait_cycles(500);
    q.delete();
    push_write(q, TableDefaultAction, 0, StagingBits'(second.default_action), ActionImageBits);
    spec_class_writes(q, second);
    run_update(q, no_writes, second);
    wait_cycles(3000);

    // Flip back to the first classes
    note("first class table written again and flipped under traffic");
    q.delete();
    push_write(q, TableDefaultAction, 0, StagingBits'(first.default_action), ActionImageBits);
    spec_class_writes(q, first);
    run_update(q, no_writes, first);
    wait_cycles(3000);
    spec_feed_on = 1'b0;
    wait_results();
    spec_counts_check(lookups, banks, keys, sum, "across two FLIPs");
    foreach (rule_index[i])
      note($sformatf("rule %0d (%s): %0d hits", rule_index[i], names[i], rule_hits[rule_index[i]]));
    check(rule_hits[1026] > 0, "the catch-all in bank 8 never won for VRF 1 in the second table");
    note($sformatf("results per epoch: %0d in epoch 0, %0d in epoch 1", sb_epoch_results[0],
                   sb_epoch_results[1]));
  endtask

  // Reset values of the tables
  task automatic spec_reset_tables(string when, int unsigned rule_indices[$]);
    int unsigned indices[$] = '{0, 127, 128, 1023, 1920, 2047};
    note($sformatf("%s: every flop table at its reset value", when));
    for (int unsigned k = 0; k < ClassCount; k++)
      spec_expect_entry(TableClass, k, '0, 2, when);
    spec_expect_entry(TableDefaultMask, 0, StagingBits'(16'hFFFF), 1, when);
    if (PortRangeEn) begin
      for (int unsigned k = 0; k < RangeCount; k++) begin
        spec_expect_entry(TableSrcRange, k, '0, 1, when);
        spec_expect_entry(TableDstRange, k, '0, 1, when);
      end
    end
    spec_expect_entry(TableDefaultAction, 0, '0, 2, when);
    spec_expect_entry(TableDstRoot, 0, '0, StagingWords, when);
    if (SrcTrieEn) spec_expect_entry(TableSrcRoot, 0, '0, StagingWords, when);

    note($sformatf("%s: rule valid bits and counters at zero", when));
    indices = {indices, rule_indices};
    foreach (indices[i]) begin
      spec_expect_entry(TableRuleValid, indices[i], '0, 1, when);
      if (CountersEn) spec_expect_entry(TableCounter, indices[i], '0, 2, when);
    end
  endtask

  // Root with nonzero fields in every READBACK word and no children. Its
  // matches read results result_index to result_index + SpecRootResults - 1.
  localparam int unsigned SpecRootResults = 12;

  function automatic logic [StagingBits-1:0] spec_busy_root(int unsigned result_index);
    cay_trie_root_t root;
    root = '0;
    root.valid = 1'b1;
    root.zero_valid = 1'b1;
    root.zero_result = ResultIndexWidth'(result_index);
    root.node.skip_bytes = {$urandom(), $urandom()};
    for (int unsigned c = 0; c < ChunkCount; c++) begin
      root.node.chunk[c].stage = StageIndexWidth'($urandom_range(1, 15));
      root.node.chunk[c].base = LeafIndexWidth'($urandom());
    end
    for (int unsigned k = 0; k < ResultChunkCount; k++)
      root.node.result_base[k] = ResultIndexWidth'(result_index);
    for (int unsigned i = 0; i < InternalBits; i += 7) root.node.internal[i] = 1'b1;
    return StagingBits'(root);
  endfunction

  task automatic test_spec_reset_values();
    cay_rule_set set;
    cay_axi_write_t q[$];
    logic [StagingBits-1:0] readback;
    logic [31:0] value;
    logic [31:0] lookups;
    logic [31:0] banks;
    longint unsigned keys;
    longint unsigned sum;
    int unsigned used[$] = '{100, 700, 1500};
    bit moved;

    wait_ready();
    spec_reset_tables("after power-up", used);

    // Check epoch 0 through keys
    note("keys after power-up: every bank enabled, default action zero");
    spec_counts_mark(lookups, banks, keys, sum);
    for (int unsigned n = 0; n < 200; n++) key_script.push_back(spec_class_key());
    wait_results();
    spec_counts_check(lookups, banks, keys, sum, "after power-up");

    // Program every table in both epochs
    note("every table programmed and flipped, so that both copies hold it");
    set = empty_set(64'hD1D2_D3D4_0000_0001);
    set.classes_on = 1'b1;
    for (int unsigned k = 0; k < ClassCount; k++)
      set.classes[k] = spec_class(1'b1, 10'h3FF, 10'(100 + k), 8'($urandom()), 8'($urandom()),
                                  16'($urandom()));
    set.default_mask = 16'h0821 | 16'($urandom());
    set.rules[100] = vrf_rule(1, 64'hAA00_0000_0000_0064);
    set.rules[700] = vrf_rule(2, 64'hAA00_0000_0000_02BC);
    set.rules[1500] = vrf_rule(3, 64'hAA00_0000_0000_05DC);
    q.delete();
    push_write(q, TableDefaultAction, 0, StagingBits'(set.default_action), ActionImageBits);
    spec_class_writes(q, set);
    if (PortRangeEn) begin
      for (int unsigned k = 0; k < RangeCount; k++) begin
        push_write(q, TableSrcRange, k, StagingBits'($urandom() | 32'h1), RangeImageBits);
        push_write(q, TableDstRange, k, StagingBits'($urandom() | 32'h1), RangeImageBits);
      end
    end
    for (int unsigned n = 0; n < SpecRootResults; n++) begin
      push_write(q, TableDstResult, 300 + n, result_image(2'b11, label_of(20'h80000, 1),
                                                         label_of(20'h80000, 1)), ResultImageBits);
      if (SrcTrieEn)
        push_write(q, TableSrcResult, 500 + n,
                   result_image(2'b11, label_of(20'hC0000, 2), label_of(20'hC0000, 2)),
                   ResultImageBits);
    end
    push_write(q, TableDstRoot, 0, spec_busy_root(300), RootImageBits);
    if (SrcTrieEn) push_write(q, TableSrcRoot, 0, spec_busy_root(500), RootImageBits);
    foreach (used[i]) begin
      push_write(q, TableAction, used[i], StagingBits'(set.rules[used[i]].action), ActionImageBits);
      push_write(q, TableRule, used[i], rule_image(set.rules[used[i]], 1'b1), RuleImageBits);
    end
    run_update(q, no_writes, set);
    source_from(set);
    source_random_percent = 5;
    source_on = 1'b1;
    sink_ready_percent = 70;
    wait_cycles(3000);
    check(rule_hits[100] > 0 && rule_hits[700] > 0 && rule_hits[1500] > 0,
          "a programmed rule never hit before the reset");

    // Leave the window away from reset
    table_read(TableDstRoot, 0, StagingWords, readback);
    check(readback[32*32+:32] != 0, "READBACK 32 zero after reading a busy root");
    reg_write(RegIrqEnable, 32'h1F);
    reg_write(RegDataBase, 32'hC0FF_EE01);
    reg_write(RegDataBase + 12'd4, 32'hC0FF_EE02);
    reg_write(RegCmd, raw_cmd_word(6, TableAction, 0));
    wait_engine_idle();
    read_status(value);
    check((value & 32'h2) != 0, $sformatf("STATUS 0x%02h after an invalid opcode", value));
    check(irq, "irq_o low with STATUS set and enabled");

    // Reset in mid-traffic
    note("reset in mid-traffic");
    wait_cycles($urandom_range(20, 200));
    reset_with_first_access(4);
    sb_hits = 0;
    check(!irq, "irq_o high after the reset");
    check_clean_state("after the reset");
    reg_read(RegIrqEnable, value);
    check(value == 0, $sformatf("IRQ_ENABLE 0x%02h after the reset", value));
    reg_read(RegLookups, value);
    check(value == 32'(keys_since_reset), $sformatf("LOOKUPS %0d after %0d keys since the reset",
                                                    value, keys_since_reset));
    reg_read(RegBanks, value);
    check(value == 32'(keys_since_reset * Banks),
          $sformatf("BANKS %0d after %0d keys since the reset", value, keys_since_reset));
    for (int unsigned k = 0; k < StagingWords; k++) begin
      reg_read(RegReadbackBase + 12'(4 * k), value);
      check(value == 0, $sformatf("READBACK %0d 0x%08h after the reset", k, value));
    end

    // Write the cleared staging buffer
    reg_write(RegCmd, cmd_word(OpWrite, TableAction, 60, 1'b0));
    wait_engine_idle();
    spec_expect_entry(TableAction, 60, '0, 2, "WRITE with no DATA after the reset");
    spec_reset_tables("after a reset in mid-traffic", used);

    note("keys after the reset: every bank enabled, default action zero");
    spec_counts_mark(lookups, banks, keys, sum);
    for (int unsigned n = 0; n < 300; n++) key_script.push_back(spec_class_key());
    wait_results();
    spec_counts_check(lookups, banks, keys, sum, "after the reset");
    check(sb_hits == 0, "a key hit a rule after the reset");

    // Match on unwritten ranges
    if (PortRangeEn) begin
      cay_rule_write_t w;
      cay_raw_rule r;
      note("rules on range vector bits that were never written");
      set = empty_set(64'h0);
      r = any_rule(64'hBB00_0000_0000_0032);
      r.sport_lo = 16'd0;
      r.sport_hi = 16'd0;
      r.dport_lo = 16'd0;
      r.dport_hi = 16'd0;
      set.rules[50] = r;
      r = any_rule(64'hBB00_0000_0000_0033);
      r.sport_lo = 16'd1;
      r.sport_hi = 16'hFFFF;
      set.rules[51] = r;
      q.delete();
      w = '0;
      w.valid = 1'b1;
      w.care.src_range[3] = 1'b1;
      w.value.src_range[3] = 1'b1;
      w.care.dst_range[5] = 1'b1;
      w.value.dst_range[5] = 1'b1;
      push_write(q, TableAction, 50, StagingBits'(set.rules[50].action), ActionImageBits);
      push_write(q, TableRule, 50, StagingBits'(w), RuleImageBits);
      w = '0;
      w.valid = 1'b1;
      w.care.src_range[0] = 1'b1;
      push_write(q, TableAction, 51, StagingBits'(set.rules[51].action), ActionImageBits);
      push_write(q, TableRule, 51, StagingBits'(w), RuleImageBits);
      run_update(q, no_writes, set);
      source_from(set);
      source_random_percent = 0;
      source_outside_percent = 30;
      source_on = 1'b1;
      wait_cycles(3000);
      stop_source();
      wait_results();
      note($sformatf("port 0 rule %0d hits, nonzero source port rule %0d hits", rule_hits[50],
                     rule_hits[51]));
      check(rule_hits[50] > 0 && rule_hits[51] > 0, "a rule on an unwritten range never hit");
      source_outside_percent = 15;
    end
    stop_source();
    wait_results();
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h at the end", value));
  endtask

  // CMD fields, staging and read-back valid
  task automatic test_spec_cmd_decode();
    logic [StagingBits-1:0] readback;
    logic [StagingBits-1:0] staged;
    logic [31:0] value;
    logic [1:0] resp;
    logic [31:0] a0 = 32'hA0A0_0001;
    logic [31:0] a1 = 32'hA1A1_0002;
    logic [31:0] b0 = 32'hB0B0_0003;
    logic [31:0] reserved = 32'(7'h7F) << 9;
    cay_axi_write_t q[$];
    bit valid;
    bit moved;
    bit start_epoch;

    wait_ready();

    // Set the reserved bits
    note("WRITE and READ with the reserved CMD bits set");
    reg_write(RegDataBase, a0);
    reg_write(RegDataBase + 12'd4, a1);
    reg_write(RegCmd, cmd_word(OpWrite, TableAction, 20, 1'b0) | reserved);
    read_raw(cmd_word(OpRead, TableAction, 20, 1'b0) | reserved, 2, readback, valid, 5000, 2);
    check(valid && readback[63:0] == {a1, a0},
          $sformatf("action 20 read back 0x%016h (valid %0b), expected 0x%016h", readback[63:0],
                    valid, {a1, a0}));
    expect_status(0, "reserved CMD bits");

    // Flip with ignored fields set
    note("FLIP with table 31, index 0xFFFF and the reserved bits set");
    reg_read(RegEngine, value);
    start_epoch = value[EngineEpoch];
    reg_write(RegCmd, {16'hFFFF, 7'h7F, 5'd31, 1'b0, 3'(OpFlip)});
    wait_flip(moved);
    expect_status(0, "FLIP with ignored fields");
    send_keys(any_rule(0), 20);
    wait_results();

    // Push FLIP with clear
    note("FLIP with clear");
    reg_read(RegEngine, value);
    start_epoch = value[EngineEpoch];
    expect_command_error({16'h0000, 7'h00, 5'd0, 1'b1, 3'(OpFlip)}, StatusInvalid,
                         "FLIP with clear");
    reg_read(RegEngine, value);
    check(value[EngineEpoch] == start_epoch, "a FLIP with clear moved the epoch");
    sb_flip_cancelled_now();

    // Check invalid before range
    note("commands both invalid and out of range");
    expect_command_error(cmd_word(OpRead, TableRule, RuleCount, 1'b0), StatusInvalid,
                         "READ of RULE 2048");
    expect_command_error(cmd_word(OpRead, TableRule, 16'hFFFF, 1'b0), StatusInvalid,
                         "READ of RULE 65535");
    expect_command_error(cmd_word(OpWrite, TableCounter, RuleCount, 1'b0), StatusInvalid,
                         "WRITE of COUNTER 2048");
    expect_command_error(cmd_word(OpWrite, TableAction, RuleCount, 1'b1), StatusInvalid,
                         "WRITE of ACTION 2048 with clear");
    expect_command_error(cmd_word(OpRead, TableClass, ClassCount, 1'b1), StatusInvalid,
                         "READ of CLASS 16 with clear");
    expect_command_error(cmd_word(OpRead, TableRuleValid, RuleCount, 1'b1), StatusInvalid,
                         "READ of RULE_VALID 2048 with clear");
    expect_command_error(raw_cmd_word(0, TableClass, ClassCount), StatusInvalid,
                         "opcode 0, CLASS 16");
    expect_command_error(raw_cmd_word(7, TableAction, 4096), StatusInvalid,
                         "opcode 7, ACTION 4096");
    expect_command_error(raw_cmd_word(OpWrite, 15, 16'hFFFF), StatusInvalid,
                         "WRITE of table 15 index 65535");
    expect_command_error(raw_cmd_word(OpRead, 31, 16'h8000), StatusInvalid,
                         "READ of table 31 index 32768");
    expect_command_error({16'hFFFF, 7'h00, 5'd0, 1'b1, 3'(OpFlip)}, StatusInvalid,
                         "FLIP with clear and index 65535");
    sb_flip_cancelled_now();
    if (!SrcTrieEn) begin
      expect_command_error(cmd_word(OpRead, TableSrcRoot, 1, 1'b0), StatusInvalid,
                           "READ of absent SRC_ROOT 1");
      expect_command_error(cmd_word(OpWrite, TableSrcTrie, 5, 1'b0), StatusInvalid,
                           "WRITE of absent SRC_TRIE stage 0");
      expect_command_error(cmd_word(OpRead, TableSrcResult, ResultEntries, 1'b0), StatusInvalid,
                           "READ of absent SRC_RESULT 16384");
    end
    if (!PortRangeEn) begin
      expect_command_error(cmd_word(OpWrite, TableSrcRange, RangeCount, 1'b0), StatusInvalid,
                           "WRITE of absent SRC_RANGE 8");
      expect_command_error(cmd_word(OpRead, TableDstRange, 9, 1'b0), StatusInvalid,
                           "READ of absent DST_RANGE 9");
    end
    if (!CountersEn)
      expect_command_error(cmd_word(OpRead, TableCounter, RuleCount, 1'b1), StatusInvalid,
                           "READ-clear of absent COUNTER 2048");
    reg_read(RegEngine, value);
    check(value[EngineEpoch] == start_epoch, "the epoch moved during the error cases");

    // Discard a READ behind an error
    note("READ discarded behind a command error");
    read_raw(cmd_word(OpRead, TableAction, 20, 1'b0), 2, readback, valid, 5000, 2);
    check(valid && readback[63:0] == {a1, a0}, "READ of action 20 failed ahead of the error");
    q.delete();
    push_raw_cmd(q, raw_cmd_word(4, TableAction, 20));
    push_read(q, TableAction, 21, 1'b0);
    stream(q);
    wait_engine_idle();
    reg_read(RegEngine, value);
    check(!value[EngineReadback], $sformatf("ENGINE 0x%02h: read-back valid after a discarded READ",
                                            value));
    reg_read(RegReadbackBase, value);
    check(value == a0, $sformatf("READBACK 0 0x%08h after a discarded READ, expected 0x%08h", value,
                                 a0));
    expect_status(32'hA, "invalid opcode, then a READ");

    // Drop a READ at a full FIFO
    note("READ dropped by a full FIFO under a drain");
    read_raw(cmd_word(OpRead, TableAction, 20, 1'b0), 2, readback, valid, 5000, 2);
    freeze_engine();
    reg_read(RegEngine, value);
    check(value[EngineReadback], $sformatf("ENGINE 0x%02h: read-back valid lost across a FLIP",
                                           value));
    q.delete();
    for (int unsigned i = 0; i < CmdFifoDepth; i++)
      q.push_back('{addr: RegDataBase + 12'(4 * (i % 2)), data: 32'hFEED_0000 | 32'(i)});
    push_all_okay(q, "FIFO fill under the drain");
    axi_write(RegCmd, cmd_word(OpRead, TableAction, 20, 1'b0), resp);
    check(resp == RespSlverr, $sformatf("READ into the full FIFO answered %0d", resp));
    reg_read(RegEngine, value);
    check(!value[EngineReadback], $sformatf("ENGINE 0x%02h: read-back valid after a dropped READ",
                                            value));
    read_status(value);
    check(value == 32'h1, $sformatf("STATUS 0x%02h after the dropped READ, expected 0x01", value));
    reg_write(RegStatus, 32'h1);
    thaw_engine();
    reg_read(RegEngine, value);
    check(!value[EngineReadback], $sformatf("ENGINE 0x%02h: read-back valid with no READ run",
                                            value));

    // Keep the staging words
    note("staging buffer kept across WRITEs");
    reg_write(RegDataBase, a0);
    reg_write(RegDataBase + 12'd4, a1);
    reg_write(RegCmd, cmd_word(OpWrite, TableAction, 21, 1'b0));
    reg_write(RegDataBase, b0);
    reg_write(RegCmd, cmd_word(OpWrite, TableAction, 22, 1'b0));
    reg_write(RegCmd, cmd_word(OpWrite, TableAction, 23, 1'b0));
    wait_engine_idle();
    spec_expect_entry(TableAction, 21, StagingBits'({a1, a0}), 2, "both words staged");
    spec_expect_entry(TableAction, 22, StagingBits'({a1, b0}), 2, "only DATA 0 staged again");
    spec_expect_entry(TableAction, 23, StagingBits'({a1, b0}), 2, "no DATA staged again");

    // Write narrow tables from a full buffer
    note("WRITEs of narrow tables from a full staging buffer");
    for (int unsigned k = 0; k < StagingWords; k++) staged[32*k+:32] = $urandom() | 32'h8000_0001;

    // Clear the root's kind, valid, depth and skip
    staged[1023:1010] = '0;
    for (int unsigned k = 0; k < StagingWords; k++)
      reg_write(RegDataBase + 12'(4 * k), staged[32*k+:32]);
    reg_write(RegCmd, cmd_word(OpWrite, TableDstRoot, 0, 1'b0));
    reg_write(RegCmd, cmd_word(OpWrite, TableDefaultMask, 0, 1'b0));
    reg_write(RegCmd, cmd_word(OpWrite, TableClass, 3, 1'b0));
    reg_write(RegCmd, cmd_word(OpWrite, TableAction, 24, 1'b0));
    wait_engine_idle();
    spec_expect_entry(TableDstRoot, 0, staged & ((StagingBits'(1) << RootImageBits) - 1),
                      StagingWords, "1,040-bit root");
    spec_expect_entry(TableDefaultMask, 0, staged & ((StagingBits'(1) << MaskImageBits) - 1),
                      StagingWords, "16-bit default mask after the root");
    spec_expect_entry(TableClass, 3, staged & ((StagingBits'(1) << ClassImageBits) - 1),
                      StagingWords, "53-bit class entry");
    spec_expect_entry(TableAction, 24, staged & ((StagingBits'(1) << ActionImageBits) - 1),
                      StagingWords, "64-bit action");
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h at the end", value));
  endtask

  // Compare both bits of RULE_VALID
  task automatic spec_expect_valid(int unsigned index, logic [1:0] expected, string what);
    logic [StagingBits-1:0] readback;
    table_read(TableRuleValid, index, 1, readback);
    check(readback[31:0] == 32'(expected),
          $sformatf("%s: RULE_VALID %0d reads 0x%0h, expected 0x%0h", what, index, readback[31:0],
                    expected));
  endtask

  task automatic spec_expect_epoch(bit expected, string what);
    logic [31:0] value;
    reg_read(RegEngine, value);
    check(value[EngineEpoch] == expected, $sformatf("%s: ENGINE 0x%02h, expected epoch %0d", what,
                                                    value, expected));
  endtask

  // Epoch valid bits
  task automatic test_spec_epoch_bits();
    cay_rule_set set;
    cay_rule_set labelled;
    cay_axi_write_t q[$];
    cay_raw_rule rule;
    cay_raw_rule under;
    cay_raw_rule outside;
    logic [31:0] value;
    cay_trie_root_t root;

    wait_ready();
    rule = vrf_rule(4, 64'h4040_0000_0000_0028);

    // Write rule 40 for the next epoch
    note("rule 40 written valid in the next epoch");
    push_write(q, TableAction, 40, StagingBits'(rule.action), ActionImageBits);
    push_write(q, TableRule, 40, rule_image(rule, 1'b1), RuleImageBits);
    stream(q);
    wait_engine_idle();
    spec_expect_valid(40, 2'b10, "written in epoch 0");
    send_keys(rule, 20);
    wait_results();
    check(rule_hits[40] == 0, "rule 40 hit before its FLIP");

    // Flip and retire the valid bit
    set = empty_set(0);
    set.rules[40] = rule;
    run_update(no_writes, no_writes, set);
    spec_expect_epoch(1'b1, "first FLIP");
    spec_expect_valid(40, 2'b11, "after the first FLIP");
    send_keys(rule, 20);
    wait_results();
    check(rule_hits[40] > 0, "rule 40 never hit after its FLIP");

    // Write RULE_VALID from image bit 0
    note("RULE_VALID writes in epoch 1");
    table_write(TableRuleValid, 40, StagingBits'(2'b00), RuleValidImageBits);
    spec_expect_valid(40, 2'b10, "RULE_VALID 0");
    table_write(TableRuleValid, 40, StagingBits'(32'hFFFF_FFFE), 32);
    spec_expect_valid(40, 2'b10, "RULE_VALID image 0xFFFFFFFE");
    table_write(TableRuleValid, 40, StagingBits'(2'b01), RuleValidImageBits);
    spec_expect_valid(40, 2'b11, "RULE_VALID 1");

    // Delete rule 40 in the next epoch
    table_write(TableRule, 40, rule_image(rule, 1'b0), RuleImageBits);
    spec_expect_valid(40, 2'b10, "RULE rewritten with valid clear");
    rule_hits[40] = 0;
    send_keys(rule, 20);
    wait_results();
    check(rule_hits[40] > 0, "rule 40 stopped hitting in epoch 1 after a next-epoch delete");

    // Flip and retire the deletion
    set = empty_set(0);
    run_update(no_writes, no_writes, set);
    spec_expect_epoch(1'b0, "second FLIP");
    spec_expect_valid(40, 2'b00, "after the second FLIP");
    rule_hits[40] = 0;
    send_keys(rule, 20);
    wait_results();
    check(rule_hits[40] == 0, "rule 40 hit after its deletion was flipped");

    // Reach a result entry of the other epoch
    note("result entry not valid in the key's epoch");
    under = vrf_rule(8, 64'h4242_0000_0000_002A);
    under.dst = make_prefix({8'h20, 120'd0}, 8);
    outside = vrf_rule(8, 64'h4545_0000_0000_002D);
    labelled = empty_set(64'h0EE0_0000_0000_0001);
    labelled.rules[42] = under;
    labelled.rules[45] = outside;
    set = labelled.clone();
    set.rules[42] = null;
    q.delete();
    push_write(q, TableDstResult, 0, result_image(2'b01, label_of(20'h80000, 1),
                                                 label_of(20'h80000, 1)), ResultImageBits);
    push_write(q, TableDstRoot, 0, root_slash8_image(8'h20), RootImageBits);
    push_write(q, TableDefaultAction, 0, StagingBits'(set.default_action), ActionImageBits);
    push_write(q, TableAction, 42, StagingBits'(under.action), ActionImageBits);
    push_write(q, TableRule, 42, rule_image(under, 1'b1, 20'h80000, 1), RuleImageBits);
    push_write(q, TableAction, 45, StagingBits'(outside.action), ActionImageBits);
    push_write(q, TableRule, 45, rule_image(outside, 1'b1), RuleImageBits);
    run_update(q, no_writes, set);
    spec_expect_epoch(1'b1, "third FLIP");
    expect_status(0, "before the keys");
    outside = vrf_rule(8, 0);
    outside.dst = make_prefix({8'h30, 120'd0}, 8);
    source_outside_percent = 0;
    source_random_percent = 0;
    send_keys(outside, 40);
    wait_results();
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h after keys that match no prefix", value));
    send_keys(under, 40);
    wait_results();
    read_status(value);
    check(value == 32'h10, $sformatf("STATUS 0x%02h after keys reached an invalid result entry",
                                     value));
    check(rule_hits[45] > 0, "no key on the invalid result entry reached rule 45");
    reg_write(RegStatus, 32'h10);

    // Validate the entry with no keys in flight
    note("result entry made valid in the current epoch");
    table_write(TableDstResult, 0, result_image(2'b11, label_of(20'h80000, 1),
                                               label_of(20'h80000, 1)), ResultImageBits);
    wait_engine_idle();
    sb_replace_sets(labelled, labelled);
    send_keys(under, 40);
    wait_results();
    check(rule_hits[42] > 0, "rule 42 never hit once its result entry was valid");
    expect_status(0, "keys on the valid result entry");

    // Walk a root whose valid bit is clear
    note("root with its valid bit clear and internal bits set");
    root = cay_trie_root_t'(root_slash8_image(8'h20));
    root.valid = 1'b0;
    root.zero_valid = 1'b1;
    q.delete();
    push_write(q, TableDstRoot, 0, StagingBits'(root), RootImageBits);
    run_update(q, no_writes, set);
    spec_expect_epoch(1'b0, "fourth FLIP");
    rule_hits[42] = 0;
    send_keys(under, 40);
    wait_results();
    check(rule_hits[42] == 0, "a key matched a prefix of an empty root");
    expect_status(0, "keys on an empty root");
    source_outside_percent = 15;
    source_random_percent = 5;
  endtask

  task automatic run_spec_test(string name);
    case (name)
      "spec_credits": test_spec_credits();
      "spec_slot_timing": test_spec_slot_timing();
      "spec_classes": test_spec_classes();
      "spec_reset_values": test_spec_reset_values();
      "spec_cmd_decode": test_spec_cmd_decode();
      "spec_epoch_bits": test_spec_epoch_bits();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
