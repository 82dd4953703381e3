// Classification and update tests

  task automatic test_basic_classify();
    cay_prefix_t src_pool[$];
    cay_prefix_t dst_pool[$];
    cay_rule_set set;
    bit ok;

    wait_ready();
    prefix_pool(src_pool, 3, 6);
    prefix_pool(dst_pool, 3, 8);
    set = random_set(48, src_pool, dst_pool);
    note($sformatf("loading %0d random rules", set.count()));
    load_initial(set, ok);
    source_from(set);
    source_on = 1'b1;
    sink_ready_percent = 70;
    note("classifying at one key per cycle with random backpressure");
    wait_cycles(20000);
    stop_source();
    wait_results();
    check(sb_hits > 0, "no key hit a rule");
  endtask

  task automatic test_throughput();
    cay_prefix_t src_pool[$];
    cay_prefix_t dst_pool[$];
    cay_rule_set set;
    bit ok;
    real rate;
    int unsigned writes;
    int unsigned errors_before;

    wait_ready();
    prefix_pool(src_pool, 2, 6);
    prefix_pool(dst_pool, 2, 6);
    set = random_set(32, src_pool, dst_pool);
    for (int i = 1900; i < RuleCount; i++) set.rules[i] = null;
    load_set(set, ok);
    if (!ok) note("measuring on the empty tables");
    source_from(set);
    source_on = 1'b1;
    sink_ready_percent = 100;
    wait_cycles(200);

    // Measure with no updates
    measure_window(20000);
    rate = real'(window_keys) / real'(window_cycles);
    note($sformatf("no updates: %0d keys in %0d cycles, %.4f keys per cycle", window_keys,
                   window_cycles, rate));
    check(window_keys == window_cycles, "fewer than one key per cycle without updates");

    // Write one table word every 64 cycles, stage-15 trie words and actions
    errors_before = write_slverr_count;
    writes = 0;
    fork
      measure_window(64 * 300);
      begin
        for (int unsigned n = 0; n < 300; n++) begin
          cay_axi_write_t q[$];
          if (n % 2 == 0)
            push_write(q, TableDstTrie, trie_index(15, 1023 - (n / 2) % 8), empty_node_image(2'b00),
                       TrieImageBits);
          else push_write(q, TableAction, 1900 + (n / 2) % 100, StagingBits'(random_action()),
                          ActionImageBits);
          stream_blind(q);
          writes++;
          wait_cycles(64);
        end
      end
    join
    rate = real'(window_keys) / real'(window_cycles);
    note($sformatf("one write every 64 cycles: %0d writes, %0d keys in %0d cycles, %.4f keys per cycle",
                   writes, window_keys, window_cycles, rate));
    check(rate >= 0.98, $sformatf("%.4f keys per cycle under updates, below 0.98", rate));
    wait_engine_idle();
    check(write_slverr_count == errors_before, "paced writes answered with SLVERR");
    stop_source();
    wait_results();
    note($sformatf("latency %0d to %0d cycles, %0d results at exactly %0d", sb_latency_min,
                   sb_latency_max, sb_latency_checked, Latency));
  endtask

  // Eight classes by VRF, each in its own two banks. The model takes the class
  // table from here, while the host derives the one it writes from the rules.
  function automatic cay_rule_set class_set(int unsigned per_class, ref cay_prefix_t src_pool[$],
                                            ref cay_prefix_t dst_pool[$]);
    cay_rule_set set = empty_set(random_action());
    set.classes_on = 1'b1;
    set.default_mask = '0;
    for (int unsigned c = 0; c < 8; c++) begin
      set.classes[c].valid = 1'b1;
      set.classes[c].vrf_care = '1;
      set.classes[c].vrf_value = 10'(c + 1);
      set.classes[c].bank_mask = BankCount'(2'b11) << (2 * c);
      for (int unsigned n = 0; n < per_class; n++) begin
        int unsigned index = c * 2 * BankEntries + n * (2 * BankEntries / per_class);
        cay_raw_rule r = random_rule(src_pool, dst_pool);
        r.vrf_value = 10'(c + 1);
        r.vrf_mask  = 10'h3FF;
        r.next_hdr_mask = 8'h00;
        set.rules[index] = r;
      end
    end
    return set;
  endfunction

  task automatic test_banks();
    cay_prefix_t src_pool[$];
    cay_prefix_t dst_pool[$];
    cay_rule_set set;
    cay_axi_write_t ahead[$];
    cay_axi_write_t behind[$];
    string reason;
    logic [31:0] lookups;
    logic [31:0] banks;
    longint unsigned keys;
    longint unsigned model_banks;
    real per_lookup;

    wait_ready();
    prefix_pool(src_pool, 4, 8);
    prefix_pool(dst_pool, 4, 8);
    set = class_set(24, src_pool, dst_pool);
    if (!host.stage(set, reason)) begin
      fail($sformatf("host rejected the class set: %s", reason));
      return;
    end
    host.emit_before_flip(ahead);
    host.emit_after_flip(behind);

    run_update(ahead, behind, set);
    host.flipped();

    reg_read(RegLookups, lookups);
    reg_read(RegBanks, banks);
    keys = keys_accepted;
    model_banks = sb_model_banks;
    source_from(set);
    source_random_percent = 5;
    source_on = 1'b1;
    sink_ready_percent = 90;
    wait_cycles(20000);
    stop_source();
    wait_results();
    begin
      logic [31:0] lookups_end;
      logic [31:0] banks_end;
      reg_read(RegLookups, lookups_end);
      reg_read(RegBanks, banks_end);
      lookups = lookups_end - lookups;
      banks = banks_end - banks;
    end
    keys = keys_accepted - keys;
    model_banks = sb_model_banks - model_banks;
    per_lookup = (lookups == 0) ? 0.0 : real'(banks) / real'(lookups);
    note($sformatf("banks: %0d lookups, %0d banks compared, %.3f banks per lookup (target 3.0)",
                   lookups, banks, per_lookup));
    note($sformatf("banks: %0d keys accepted, %0d banks enabled by the model's class table",
                   keys, model_banks));
    check(banks == 32'(model_banks),
          $sformatf("BANKS moved by %0d, the model's class table gives %0d", banks, model_banks));
    check(lookups == 32'(sb_results), $sformatf("LOOKUPS moved by %0d for %0d keys", lookups,
                                                sb_results));
    check(lookups > 0 && per_lookup <= 3.0, "more than 3.0 banks compared per lookup");
  endtask

  task automatic update_under_traffic(cay_rule_set next, output bit ok);
    string reason;
    cay_axi_write_t ahead[$];
    cay_axi_write_t behind[$];
    ok = host.stage(next, reason);
    if (!ok) begin
      fail($sformatf("host rejected the update: %s", reason));
      return;
    end
    host.emit_before_flip(ahead);
    host.emit_after_flip(behind);
    note($sformatf("update: %0d writes before the FLIP, %0d after", ahead.size(), behind.size()));
    run_update(ahead, behind, next);
    host.flipped();
  endtask

  task automatic test_flip_traffic();
    cay_prefix_t src_pool[$];
    cay_prefix_t dst_pool[$];
    cay_rule_set first;
    cay_rule_set second;
    cay_rule_set third;
    bit ok;

    wait_ready();
    prefix_pool(src_pool, 3, 6);
    prefix_pool(dst_pool, 3, 8);
    first = random_set(40, src_pool, dst_pool);
    load_set(first, ok);
    second = mutate_set(first, 10, 10, src_pool, dst_pool);
    third = mutate_set(second, 10, 10, src_pool, dst_pool);
    source_from(first);
    source_from(second, 1'b1);
    source_from(third, 1'b1);
    source_on = 1'b1;
    sink_ready_percent = 100;
    wait_cycles(500);
    note("FLIP to the second set at full rate");
    update_under_traffic(second, ok);
    wait_cycles(500);
    note("FLIP to the third set at full rate");
    update_under_traffic(third, ok);
    wait_cycles(500);
    stop_source();
    wait_results();
    note($sformatf("results per epoch: %0d in epoch 0, %0d in epoch 1", sb_epoch_results[0],
                   sb_epoch_results[1]));
  endtask

  // Pad a queue with DATA writes so that a blind push overflows the FIFO
  function automatic void pad_writes(ref cay_axi_write_t q[$], input int unsigned total);
    cay_axi_write_t pad;
    pad.addr = RegDataBase;
    pad.data = 32'h0;
    while (q.size() < total) q.push_back(pad);
  endfunction

  // Update under a stalled sink with the FIFO overflowed behind or ahead of the FLIP
  task automatic stall_update(cay_rule_set next, bit overflow_behind);
    cay_axi_write_t ahead[$];
    cay_axi_write_t retire[$];
    cay_axi_write_t flood[$];
    string reason;
    logic [31:0] engine;
    logic [31:0] status;
    int unsigned errors_before;
    bit ok;

    ok = host.stage(next, reason);
    if (!ok) begin
      fail($sformatf("host rejected the update: %s", reason));
      return;
    end
    host.emit_before_flip(ahead);
    host.emit_after_flip(retire);
    if (overflow_behind)
      note($sformatf("sink stalled, %0d writes before the FLIP, %0d after, overflow behind it",
                     ahead.size(), retire.size()));
    else
      note($sformatf("sink stalled, %0d writes before the FLIP, %0d after, overflow ahead of it",
                     ahead.size(), retire.size()));
    sink_stall = 1'b1;
    errors_before = write_slverr_count;

    if (overflow_behind) begin
      stream(ahead);
      wait_engine_idle();
      flood.delete();
      push_flip(flood);
      sb_prepare_flip(next);
      stream_blind(flood);
      wait_cycles(100);
      reg_read(RegEngine, engine);
      check(engine[EngineDrain], $sformatf("ENGINE 0x%02h: no drain pending under the stall",
                                           engine));
      flood = retire;
      pad_writes(flood, 3 * CmdFifoDepth);
      stream_blind(flood);
    end else begin
      flood = ahead;
      pad_writes(flood, ahead.size() + 3 * CmdFifoDepth);
      push_flip(flood);
      sb_prepare_flip(next);
      stream_blind(flood);
    end
    wait_writes_idle();
    read_status(status);
    check(status[StatusOverflow], $sformatf("STATUS 0x%02h: no overflow", status));
    note($sformatf("%0d writes dropped with SLVERR, STATUS 0x%02h",
                   write_slverr_count - errors_before, status));
    wait_cycles(3000);
    check(sb_queue.size() > 0, "no key waiting under the stall");
    sink_stall = 1'b0;

    // Time the drain once the sink is ready
    if (overflow_behind) begin
      longint unsigned resumed = cycle;
      do reg_read(RegEngine, engine); while (engine[EngineDrain] && cycle - resumed < 2000);
      note($sformatf("drain pending cleared %0d cycles after the sink resumed (bound %0d)",
                     cycle - resumed, Latency + ResultQueueDepth + 1));
      check(cycle - resumed <= Latency + ResultQueueDepth + 1 + 4,
            "drain outlasted its bound after the sink resumed");
    end

    // Recover as the epoch decides
    wait_engine_idle();
    reg_read(RegEngine, engine);
    read_status(status);
    reg_write(RegStatus, status);
    if (engine[EngineEpoch] != sb_epoch) begin
      note("epoch moved, resending the retire writes");
      check(overflow_behind, "a FLIP behind the overflow ran");
      sb_flip_confirmed();
      host.flipped();
      stream(retire);
      wait_engine_idle();
    end else begin
      note("epoch unchanged, resending the whole update");
      check(!overflow_behind, "the FLIP ahead of the overflow did not run");
      sb_flip_cancelled_now();
      run_update(ahead, retire, next);
      host.flipped();
    end
    read_status(status);
    check(status == 0, $sformatf("STATUS 0x%02h after the recovery", status));
  endtask

  task automatic test_flip_stall();
    cay_prefix_t src_pool[$];
    cay_prefix_t dst_pool[$];
    cay_rule_set sets[4];
    bit ok;

    wait_ready();
    prefix_pool(src_pool, 3, 6);
    prefix_pool(dst_pool, 3, 8);
    sets[0] = random_set(40, src_pool, dst_pool);
    load_set(sets[0], ok);
    if (!ok) return;
    source_rules.delete();
    for (int k = 1; k < 4; k++) sets[k] = mutate_set(sets[k-1], 12, 12, src_pool, dst_pool);
    for (int k = 0; k < 4; k++) source_from(sets[k], 1'b1);
    source_on = 1'b1;
    sink_ready_percent = 100;
    wait_cycles(300);

    stall_update(sets[1], 1'b1);
    wait_cycles(500);
    stall_update(sets[2], 1'b0);
    wait_cycles(500);

    // Prove the recovered state with a further update
    note("next update after the recoveries");
    update_under_traffic(sets[3], ok);
    wait_cycles(500);
    stop_source();
    wait_results();
  endtask

  task automatic test_flip_behind_write();
    cay_axi_write_t q[$];
    cay_rule_set set;
    logic [StagingBits-1:0] readback;
    bit moved;

    wait_ready();
    set = empty_set(0);
    source_on = 1'b0;

    // Write the result entries that the roots below point at
    push_write(q, TableDstResult, 0, result_image(2'b11, label_of(20'h80000, 1),
                                                 label_of(20'h80000, 1)), ResultImageBits);
    if (SrcTrieEn)
      push_write(q, TableSrcResult, 0, result_image(2'b11, label_of(20'h80000, 1),
                                                   label_of(20'h80000, 1)), ResultImageBits);
    stream(q);
    wait_engine_idle();

    // Write each double-buffered table with a FLIP right behind, then FLIP again
    for (int t = 0; t <= 6; t++) begin
      logic [StagingBits-1:0] image;
      int unsigned bits;
      cay_axi_write_t flip[$];
      if (!SrcTrieEn && t == 5) continue;
      if (!PortRangeEn && (t == 2 || t == 3)) continue;
      case (t)
        0: begin
          cay_class_entry_t entry = '0;
          entry.valid = 1'b1;
          entry.bank_mask = 16'hFFFF;
          entry.vrf_care = '1;
          entry.vrf_value = 10'd9;
          image = StagingBits'(entry);
          bits = ClassImageBits;
        end
        1: begin
          image = StagingBits'(16'h7FFF);
          bits = MaskImageBits;
        end
        2, 3: begin
          image = StagingBits'({16'd2000, 16'd1000});
          bits = RangeImageBits;
        end
        4: begin
          image = StagingBits'(64'hD0D0_0000_0000_0001);
          bits = ActionImageBits;
          set.default_action = 64'hD0D0_0000_0000_0001;
        end
        default: begin
          image = root_slash8_image(8'h30);
          bits = RootImageBits;
        end
      endcase
      q.delete();
      push_write(q, cay_table_e'(t), 0, image, bits);
      push_flip(q);
      sb_prepare_flip(set);
      stream(q);
      wait_flip(moved);
      wait_engine_idle();
      q.delete();
      push_flip(q);
      sb_prepare_flip(set);
      stream(q);
      wait_flip(moved);
      wait_engine_idle();
      table_read(cay_table_e'(t), 0, (bits + 31) / 32, readback);
      check((readback & ((StagingBits'(1) << bits) - 1)) == image,
            $sformatf("table %0d lost a write that a FLIP followed closely", t));
      send_keys(any_rule(0), 4);
      wait_results();
    end

    // Write a rule and its action right ahead of a FLIP
    set.rules[77] = vrf_rule(3, 64'h7777);
    q.delete();
    push_write(q, TableAction, 77, StagingBits'(64'h7777), ActionImageBits);
    push_write(q, TableRule, 77, rule_image(set.rules[77], 1'b1), RuleImageBits);
    push_flip(q);
    sb_prepare_flip(set);
    stream(q);
    wait_flip(moved);
    q.delete();
    push_flip(q);
    sb_prepare_flip(set);
    stream(q);
    wait_flip(moved);
    wait_engine_idle();
    send_keys(set.rules[77], 20);
    send_keys(any_rule(0), 20);
    wait_results();
    check(rule_hits[77] > 0, "rule written right ahead of a FLIP never hit");
  endtask

  task automatic test_reencode();
    cay_prefix_t dst_pool[$];
    cay_prefix_t src_pool[$];
    cay_rule_set set;
    cay_axi_write_t ahead[$];
    cay_axi_write_t behind[$];
    string reason;
    bit ok;
    int unsigned slots;
    longint unsigned start_cycle;
    longint unsigned start_keys;
    longint unsigned cycles;
    longint unsigned keys;

    wait_ready();

    // Reference 1,000 prefixes, /64s under /32s, from 2,048 valid rules
    shallow_pool(src_pool, SrcTrieEn ? 500 : 1, 16'h2001);
    shallow_pool(dst_pool, SrcTrieEn ? 500 : 1000, 16'h2400);
    note($sformatf("%0d source and %0d destination prefixes", SrcTrieEn ? src_pool.size() : 0,
                   dst_pool.size()));
    set = empty_set(random_action());
    for (int unsigned i = 0; i < RuleCount; i++) begin
      set.rules[i] = random_rule(src_pool, dst_pool);
      if (i < src_pool.size() && SrcTrieEn) set.rules[i].src = src_pool[i];
      if (i < dst_pool.size()) set.rules[i].dst = dst_pool[i];
    end
    host.scheme = SchemeBasic;
    load_initial(set, ok);
    if (!ok) return;
    source_from(set);
    source_on = 1'b1;
    sink_ready_percent = 100;
    wait_cycles(200);

    // Re-encode with the adaptive scheme under full-rate traffic
    host.reencode(SchemeAdaptive);
    host.emit_before_flip(ahead);
    host.emit_after_flip(behind);
    slots = count_slots(ahead) + count_slots(behind);
    note($sformatf("re-encode: %0d writes before the FLIP, %0d after, %0d slots", ahead.size(),
                   behind.size(), slots));
    check(slots > 0, "the re-encode changed no label");
    start_cycle = cycle;
    start_keys = keys_accepted;
    run_update(ahead, behind, set);
    host.flipped();
    cycles = cycle - start_cycle;
    keys = keys_accepted - start_keys;
    note($sformatf("re-encode committed: %0d cycles, %0d keys, %0d slots", cycles, keys, slots));
    check(keys + slots + 2 >= cycles,
          $sformatf("%0d keys in %0d cycles with %0d slots: keys stalled beyond their slots", keys,
                    cycles, slots));
    stop_source();
    wait_results();
  endtask

  task automatic test_capacity();
    cay_rule_set set;
    bit ok;
    int unsigned shape;

    wait_ready();
    if (!$value$plusargs("SHAPE=%d", shape)) shape = 0;

    // Place 8,192 destination prefixes, the first 2,048 in rules
    // Only the clustered shape also fills the source trie, to keep the load time down.
    set = empty_set(random_action());
    for (int unsigned i = 0; i < 8192; i++) begin
      logic [127:0] addr;
      int unsigned len;
      case (shape)
        1: begin
          addr = {16'h2001, 16'h0db8, 16'(i / 256), 8'(i % 256), 8'h00, 64'h1};
          len  = 128;
        end
        2: begin
          addr = {16'h2001, 16'h0db8, 16'h0007, 11'd0, 5'(i % 32), $urandom(), $urandom()};
          len  = 128;
        end
        3: begin
          addr = {16'h2001, 16'h0db8, 32'(i / 2), 62'd0, 2'(i % 2 + 1)};
          len  = 128;
        end
        default: begin
          addr = {16'h2001, 16'h0db8, 8'(i / 64), 8'd0, 8'(i % 64), 72'd0};
          len  = 56;
        end
      endcase
      if (i < RuleCount) begin
        cay_raw_rule r = any_rule(random_action());
        r.dst = make_prefix(addr, len);
        if (SrcTrieEn && shape == 0) r.src = make_prefix(~addr, len);
        set.rules[i] = r;
      end else begin
        set.extra_prefixes[1].push_back(make_prefix(addr, len));
        if (SrcTrieEn && shape == 0) set.extra_prefixes[0].push_back(make_prefix(~addr, len));
      end
    end
    note($sformatf("capacity shape %0d: 8192 destination prefixes, %0d source, %0d rules", shape,
                   (SrcTrieEn && shape == 0) ? 8192 : 0, set.count()));
    load_initial(set, ok);
    if (!ok) return;
    note($sformatf("destination words per stage:%s", host.stage_usage(1, 1'b0)));
    if (SrcTrieEn) note($sformatf("source words per stage:%s", host.stage_usage(0, 1'b0)));
    source_from(set);
    source_on = 1'b1;
    sink_ready_percent = 90;
    wait_cycles(10000);
    stop_source();
    wait_results();
  endtask

  task automatic test_corners();
    cay_rule_set set;
    cay_raw_rule r;
    bit ok;
    logic [127:0] base = {16'h2001, 16'h0db8, 96'd0};

    wait_ready();
    set = empty_set(64'hC0C0);

    // Add /0 and /128, ranges at both ends, the full range and lo above hi
    r = any_rule(64'h0101);
    r.dst = make_prefix({base[127:64], 64'h1}, 128);
    set.rules[1] = r;
    r = any_rule(64'h0202);
    r.dport_lo = 16'd0;
    r.dport_hi = PortRangeEn ? 16'd99 : 16'd127;
    r.vrf_value = 10'd2;
    r.vrf_mask = '1;
    set.rules[2] = r;
    r = any_rule(64'h0303);
    r.sport_lo = PortRangeEn ? 16'd65000 : 16'd64512;
    r.sport_hi = 16'hFFFF;
    r.vrf_value = 10'd3;
    r.vrf_mask = '1;
    set.rules[3] = r;
    if (PortRangeEn) begin
      r = any_rule(64'h0404);
      r.dport_lo = 16'd500;
      r.dport_hi = 16'd400;
      r.vrf_value = 10'd4;
      r.vrf_mask = '1;
      set.rules[4] = r;
    end

    // Add an ancestor and a descendant whose label may extend it with zeros
    r = any_rule(64'h0505);
    r.dst = make_prefix({base[127:96], 16'h0000, 80'd0}, 48);
    set.rules[5] = r;
    r = any_rule(64'h0606);
    r.dst = make_prefix(base, 32);
    r.vrf_value = 10'd6;
    r.vrf_mask = '1;
    set.rules[6] = r;

    // Add an only child under a source prefix
    if (SrcTrieEn) begin
      r = any_rule(64'h0707);
      r.src = make_prefix({16'h2600, 112'd0}, 16);
      r.vrf_value = 10'd7;
      r.vrf_mask = '1;
      set.rules[7] = r;
      r = any_rule(64'h0808);
      r.src = make_prefix({16'h2600, 16'h0001, 96'd0}, 32);
      set.rules[8] = r;
    end
    r = any_rule(64'h0909);
    r.vrf_value = 10'd9;
    r.vrf_mask = '1;
    r.sport_lo = 16'd0;
    r.sport_hi = 16'hFFFF;
    set.rules[2000] = r;

    load_set(set, ok);
    source_from(set);
    source_outside_percent = 30;
    source_on = 1'b1;
    sink_ready_percent = 80;
    wait_cycles(8000);
    stop_source();
    wait_results();
    note($sformatf("rule hits: /128 %0d, low ports %0d, high ports %0d, lo>hi %0d, /48 %0d, /32 %0d",
                   rule_hits[1], rule_hits[2], rule_hits[3], rule_hits[4], rule_hits[5],
                   rule_hits[6]));
    check(rule_hits[4] == 0, "a range with lo above hi matched");
    check(rule_hits[1] > 0 && rule_hits[2] > 0 && rule_hits[3] > 0 && rule_hits[5] > 0 &&
          rule_hits[6] > 0, "a corner rule never hit");
    if (SrcTrieEn) check(rule_hits[7] > 0 && rule_hits[8] > 0, "the only-child rules never hit");

    // Try a single referenced prefix against keys outside it
    set = empty_set(64'hC1C1);
    r = any_rule(64'h0A0A);
    r.dst = make_prefix(base, 32);
    set.rules[0] = r;
    load_set(set, ok);
    source_from(set);
    source_outside_percent = 50;
    source_on = 1'b1;
    wait_cycles(3000);
    stop_source();
    wait_results();
  endtask

  // A rule on the destination /8 0x20 with label 1 of length 1
  task automatic load_slash8_rule(int unsigned index, bit [63:0] action, output cay_rule_set set);
    cay_axi_write_t q[$];
    cay_raw_rule r = vrf_rule(7, action);
    r.dst = make_prefix({8'h20, 120'd0}, 8);
    set = empty_set(64'h0F0F);
    set.rules[index] = r;
    push_write(q, TableDstResult, 0, result_image(2'b11, label_of(20'h80000, 1),
                                                 label_of(20'h80000, 1)), ResultImageBits);
    push_write(q, TableDstRoot, 0, root_slash8_image(8'h20), RootImageBits);
    push_write(q, TableAction, index, StagingBits'(action), ActionImageBits);
    push_write(q, TableRule, index, rule_image(r, 1'b1, 20'h80000, 1), RuleImageBits);
    push_write(q, TableDefaultAction, 0, StagingBits'(64'h0F0F), ActionImageBits);
    run_update(q, no_writes, set);
  endtask

  task automatic test_slot_adjacent();
    cay_rule_set set;
    cay_rule_set changed;
    cay_axi_write_t q[$];
    cay_raw_rule outside;
    int unsigned slot_count = 0;

    wait_ready();
    load_slash8_rule(5, 64'hA0A0, set);
    source_rules.delete();
    source_rules.push_back(set.rules[5]);
    source_outside_percent = 10;
    source_random_percent = 0;
    source_on = 1'b1;
    sink_ready_percent = 100;
    wait_cycles(200);

    // Change the action of the rule the keys hit, exact at the slot
    note("action writes under keys on the same rule");
    for (int unsigned n = 0; n < 24; n++) begin
      bit [63:0] action = 64'hA0A0_0000_0000_0000 | 64'(n + 1);
      changed = set.clone();
      changed.rules[5].action = action;
      slot_swap_set[0] = changed;
      slot_swap_set[1] = changed;
      slot_swap_pending = 1'b1;
      arm_slot_on_cmd = 1'b1;
      q.delete();
      push_write(q, TableAction, 5, StagingBits'(action), ActionImageBits);
      stream(q);
      wait_engine_idle();
      arm_slot_on_cmd = 1'b0;
      check(!slot_swap_pending, "no slot seen for an action write");
      slot_count++;
      set = changed;
      source_gap_percent = (n % 3) * 30;
      wait_cycles($urandom_range(50));
    end

    // Rewrite the result entry and rule with the current half unchanged
    note("result entry and rule rewrites under keys reading them");
    source_gap_percent = 0;
    for (int unsigned n = 0; n < 8; n++) begin
      q.delete();
      push_write(q, TableDstResult, 0, result_image(2'b11, label_of(20'h80000, 1),
                                                   label_of(20'h80000, 1)), ResultImageBits);
      push_write(q, TableRule, 5, rule_image(set.rules[5], 1'b1, 20'h80000, 1), RuleImageBits);
      stream(q);
      wait_engine_idle();
    end

    // Delete the rule with a rewrite, then FLIP
    note("rule deleted in the next epoch under traffic");
    changed = set.clone();
    changed.rules[5] = null;
    q.delete();
    push_write(q, TableRule, 5, rule_image(set.rules[5], 1'b0, 20'h80000, 1), RuleImageBits);
    run_update(q, no_writes, changed);
    wait_cycles(300);
    stop_source();
    wait_results();
    note($sformatf("%0d action slots checked at the key boundary", slot_count));
  endtask

  task automatic read_counter(int unsigned index, bit clear, output longint unsigned value);
    logic [StagingBits-1:0] readback;
    table_read(TableCounter, index, 2, readback, clear);
    value = readback[63:0];
  endtask

  task automatic test_counters();
    cay_rule_set set;
    cay_axi_write_t q[$];
    longint unsigned value;
    longint unsigned expected;
    longint unsigned last_slot_keys;
    bit moved;

    wait_ready();
    if (!CountersEn) begin
      note("no counters in this build: COUNTER commands are invalid");
      expect_command_error(cmd_word(OpRead, TableCounter, 5, 1'b1), StatusInvalid, "READ-clear");
      expect_command_error(cmd_word(OpRead, TableCounter, 5, 1'b0), StatusInvalid, "READ");
    end

    // Load rules on VRF 7, 8 and 9 at indices 5, 6 and 9
    set = empty_set(64'h0C0C);
    set.rules[5] = vrf_rule(7, 64'h5);
    set.rules[6] = vrf_rule(8, 64'h6);
    set.rules[9] = vrf_rule(9, 64'h9);
    q.delete();
    push_write(q, TableDefaultAction, 0, StagingBits'(set.default_action), ActionImageBits);
    foreach (set.rules[i]) begin
      if (set.rules[i] == null) continue;
      push_write(q, TableAction, i, StagingBits'(set.rules[i].action), ActionImageBits);
      push_write(q, TableRule, i, rule_image(set.rules[i], 1'b1), RuleImageBits);
    end
    run_update(q, no_writes, set);

    // Count interleaved flows exactly after the drain
    note("interleaved flows");
    source_from(set);
    source_random_percent = 10;
    source_on = 1'b1;
    sink_ready_percent = 60;
    wait_cycles(5000);
    stop_source();
    wait_results();
    if (CountersEn) begin
      for (int unsigned i = 0; i < 12; i++) begin
        read_counter(i, 1'b0, value);
        check(value == rule_hits[i], $sformatf("counter %0d reads %0d, %0d keys hit the rule", i,
                                               value, rule_hits[i]));
      end
      note($sformatf("counters 5, 6, 9: %0d %0d %0d", rule_hits[5], rule_hits[6], rule_hits[9]));
    end

    // Clear a busy rule's counter with its slot at every offset against the keys
    if (CountersEn) begin
      note("READ-clear of a busy rule");
      read_counter(5, 1'b1, value);
      source_rules.delete();
      source_rules.push_back(set.rules[5]);
      source_random_percent = 0;
      source_outside_percent = 0;
      sink_ready_percent = 100;
      last_slot_keys = keys_accepted;
      source_on = 1'b1;
      for (int unsigned n = 0; n < 40; n++) begin
        source_gap_percent = (n % 4) * 25;
        wait_cycles($urandom_range(1, 12));
        arm_slot_on_cmd = 1'b1;
        read_counter(5, 1'b1, value);
        arm_slot_on_cmd = 1'b0;
        expected = slot_accepted - last_slot_keys;
        check(value == expected, $sformatf("READ-clear %0d returned %0d, %0d keys ahead of its slot",
                                           n, value, expected));
        last_slot_keys = slot_accepted;
      end
      source_on = 1'b0;
      stop_source();
      wait_results();
      read_counter(5, 1'b0, value);
      expected = keys_accepted - last_slot_keys;
      check(value == expected, $sformatf("counter 5 reads %0d after the clears, expected %0d", value,
                                         expected));
    end

    // Delete rule 9 and reuse its index, clearing the counter ahead of the FLIP
    note("delete, reuse and clear");
    q.delete();
    push_write(q, TableRule, 9, rule_image(set.rules[9], 1'b0), RuleImageBits);
    set = set.clone();
    set.rules[9] = null;
    run_update(q, no_writes, set);
    set = set.clone();
    set.rules[9] = vrf_rule(10, 64'h99);
    q.delete();
    push_write(q, TableAction, 9, StagingBits'(64'h99), ActionImageBits);
    push_write(q, TableRule, 9, rule_image(set.rules[9], 1'b1), RuleImageBits);
    if (CountersEn) push_read(q, TableCounter, 9, 1'b1);
    run_update(q, no_writes, set);
    rule_hits[9] = 0;
    source_from(set);
    source_random_percent = 5;
    source_on = 1'b1;
    wait_cycles(3000);
    stop_source();
    wait_results();
    if (CountersEn) begin
      read_counter(9, 1'b0, value);
      check(value == rule_hits[9], $sformatf("reused counter 9 reads %0d, the new rule hit %0d",
                                             value, rule_hits[9]));
    end
    check(rule_hits[9] > 0, "the reused rule never hit");
  endtask

  task automatic reload_and_check(string when, output cay_rule_set set);
    note($sformatf("%s: first keys miss, then a reload classifies", when));
    check_clean_state(when);
    source_rules.delete();
    source_rules.push_back(vrf_rule(7, 64'h5));
    sink_ready_percent = 100;
    sink_stall = 1'b0;
    send_keys(vrf_rule(7, 0), 50);
    wait_results();
    check(sb_hits == 0, $sformatf("%s: a key hit a rule after reset", when));
    load_slash8_rule(5, 64'h5151, set);
    source_rules.delete();
    source_rules.push_back(set.rules[5]);
    source_on = 1'b1;
    wait_cycles(1000);
    stop_source();
    wait_results();
  endtask

  task automatic test_reset_traffic();
    cay_rule_set set;
    cay_axi_write_t q[$];
    logic [31:0] engine;
    longint unsigned hits_before;

    wait_ready();

    // Reset in mid-traffic
    note("reset in mid-traffic");
    load_slash8_rule(5, 64'h5050, set);
    source_rules.delete();
    source_rules.push_back(set.rules[5]);
    source_on = 1'b1;
    sink_ready_percent = 60;
    wait_cycles(1000 + $urandom_range(100));
    reset_with_first_access($urandom_range(1, 8));
    sb_hits = 0;
    reload_and_check("after a reset in mid-traffic", set);

    // Reset in mid-update
    note("reset in mid-update");
    source_on = 1'b1;
    sink_ready_percent = 80;
    q.delete();
    for (int unsigned i = 0; i < 40; i++)
      push_write(q, TableAction, 100 + i, StagingBits'(random_action()), ActionImageBits);
    push_write(q, TableRule, 100, rule_image(vrf_rule(7, 0), 1'b1), RuleImageBits);
    push_flip(q);
    fork
      stream(q);
      begin
        wait_cycles(700 + $urandom_range(300));
        reset_with_first_access(3);
      end
    join
    sb_hits = 0;
    reload_and_check("after a reset in mid-update", set);

    // Reset in mid-drain
    note("reset in mid-drain");
    source_on = 1'b1;
    wait_cycles(200);
    sink_stall = 1'b1;
    wait_cycles(200);
    q.delete();
    push_flip(q);
    sb_prepare_flip(set);
    stream(q);
    wait_cycles(50);
    reg_read(RegEngine, engine);
    check(engine[EngineDrain], $sformatf("ENGINE 0x%02h: no drain pending under a stalled sink",
                                         engine));
    reset_with_first_access(2);
    sink_stall = 1'b0;
    sb_hits = 0;
    reload_and_check("after a reset in mid-drain", set);
  endtask

  task automatic run_named_test(string name);
    host = new(SrcTrieEn, PortRangeEn, CountersEn);
    host.builder.words_per_stage = TrieWords;
    host.builder.result_entries = TrieResults;
    host.stage_reserve = TrieWords / 4;
    case (name)
      "reg_access": test_reg_access();
      "first_keys": test_first_keys();
      "cmd_errors": test_cmd_errors();
      "basic_classify": test_basic_classify();
      "throughput": test_throughput();
      "banks": test_banks();
      "flip_traffic": test_flip_traffic();
      "flip_stall": test_flip_stall();
      "flip_behind_write": test_flip_behind_write();
      "reencode": test_reencode();
      "capacity": test_capacity();
      "corners": test_corners();
      "slot_adjacent": test_slot_adjacent();
      "counters": test_counters();
      "reset_traffic": test_reset_traffic();
      "small_classify": test_small_classify();
      default: begin
        if (name.substr(0, 3) == "axi_") run_axi_test(name);
        else if (name.substr(0, 4) == "spec_") run_spec_test(name);
        else if (name.substr(0, 4) == "trie_") run_trie_slot_test(name);
        else run_churn_test(name);
      end
    endcase
  endtask
