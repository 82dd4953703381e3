// Reduced-size classification test

  // Rule index of the n-th present rule, filling bank 0 first
  function automatic int unsigned present_index(int unsigned n);
    return (n / BankRules) * BankEntries + n % BankRules;
  endfunction

  // Rule on a destination prefix of the pool, never /0, so that it shadows no catch-all
  function automatic cay_raw_rule pool_rule(ref cay_prefix_t src_pool[$],
                                            ref cay_prefix_t dst_pool[$]);
    cay_raw_rule r = random_rule(src_pool, dst_pool);
    r.dst = dst_pool[$urandom_range(dst_pool.size()-1)];
    return r;
  endfunction

  // Run the source until this many keys were taken since the test began
  task automatic small_keys_until(longint unsigned first_key, longint unsigned target);
    source_on = 1'b1;
    while (keys_accepted - first_key < target) @(posedge clk);
  endtask

  // Make-before-break update under traffic, with extra writes ahead of the FLIP
  task automatic small_update(cay_rule_set next, cay_axi_write_t extra[$], output bit ok);
    string reason;
    cay_axi_write_t ahead[$];
    cay_axi_write_t behind[$];
    logic [31:0] status;
    int unsigned slot_count;

    ok = host.stage(next, reason);
    if (!ok) begin
      fail($sformatf("host rejected the update: %s", reason));
      return;
    end
    host.emit_before_flip(ahead);
    host.emit_after_flip(behind);
    foreach (extra[i]) ahead.push_back(extra[i]);
    slot_count = count_slots(ahead);
    note($sformatf(
         "update to %0d rules: %0d writes and %0d slots before the FLIP, %0d after",
         next.count(),
         ahead.size(),
         slot_count,
         behind.size()
         ));
    run_update(ahead, behind, next);
    host.flipped();
    read_status(status);
    check(status == 0, $sformatf("STATUS 0x%02h after the update", status));
  endtask

  // Write distinct images at the top and middle of the reduced trie tables and read them back
  task automatic small_table_limits();
    int unsigned words[$];
    int unsigned results[$];
    logic [TrieImageBits-1:0] word_image[$];
    logic [ResultImageBits-1:0] result_image_bits[$];
    logic [StagingBits-1:0] readback;

    note("trie word and result indices at the reduced limits");
    if (TrieWords < StageWords) begin
      expect_command_error(cmd_word(OpRead, TableDstTrie, trie_index(1, TrieWords), 1'b0),
                           StatusRange, "READ of DST_TRIE word TrieWords");
      words = '{
          trie_index(1, TrieWords - 1),
          trie_index(1, TrieWords / 2 - 1),
          trie_index(15, TrieWords - 1),
          trie_index(15, 0)
      };
    end
    if (TrieResults < ResultEntries) begin
      expect_command_error(cmd_word(OpRead, TableDstResult, TrieResults, 1'b0), StatusRange,
                           "READ of DST_RESULT entry TrieResults");
      results = '{TrieResults - 1, TrieResults / 2 - 1, 0};
    end

    // Write random words while the roots are empty, so that no key walks them
    foreach (words[i]) begin
      logic [TrieImageBits-1:0] image;
      for (int k = 0; k < TrieImageBits / 32; k++) image[32*k+:32] = $urandom();
      word_image.push_back(image);
      table_write(TableDstTrie, words[i], StagingBits'(image), TrieImageBits);
    end
    foreach (results[i]) begin
      logic [ResultImageBits-1:0] image = {$urandom(), $urandom()};
      result_image_bits.push_back(image);
      table_write(TableDstResult, results[i], StagingBits'(image), ResultImageBits);
    end
    wait_engine_idle();

    // Read every one back after all are written, so that an aliased index shows
    foreach (words[i]) begin
      table_read(TableDstTrie, words[i], TrieImageBits / 32, readback);
      check(readback[TrieImageBits-1:0] == word_image[i], $sformatf(
            "DST_TRIE stage %0d word %0d read back changed", words[i] / 1024, words[i] % 1024));
    end
    foreach (results[i]) begin
      table_read(TableDstResult, results[i], 2, readback);
      check(readback[ResultImageBits-1:0] == result_image_bits[i], $sformatf(
            "DST_RESULT entry %0d read back 0x%013h, written 0x%013h",
            results[i],
            readback[ResultImageBits-1:0],
            result_image_bits[i]
            ));
    end
    expect_status(0, "writes and reads at the reduced limits");
  endtask

  task automatic test_small_classify();
    cay_prefix_t src_pool[$];
    cay_prefix_t dst_pool[$];
    cay_rule_set first;
    cay_rule_set second;
    cay_rule_set third;
    cay_raw_rule r;
    cay_axi_write_t absent_writes[$];
    int unsigned absent[$];
    int unsigned removed[$];
    int unsigned slots;
    int unsigned host_rule;
    int unsigned zero_rule;
    int unsigned last_rule;
    int unsigned added_rule;
    longint unsigned keys;
    longint unsigned first_key;
    longint unsigned start_cycle;
    longint unsigned added_hits;
    longint unsigned checked;
    logic [StagingBits-1:0] readback;
    logic [31:0] lookups;
    logic [31:0] banks;
    logic [127:0] host_addr = {16'h2001, 16'h0db8, 16'h00aa, 16'h0001, 64'h42};
    bit ok;

    if (!$value$plusargs("KEYS=%d", keys)) keys = 3000;
    slots = (Banks * BankRules < 32) ? Banks * BankRules : 32;
    host_rule = present_index(0);
    zero_rule = present_index(1);
    added_rule = present_index(2);
    last_rule = present_index(slots - 1);
    note($sformatf(
         "%0d bank(s) of %0d rules, %0d trie words per stage, %0d results",
         Banks,
         BankRules,
         TrieWords,
         TrieResults
         ));
    note($sformatf("%0d rules used, %0d keys", slots, keys));
    check(slots >= 8, "fewer than eight rules present");
    wait_ready();
    start_cycle = cycle;

    small_table_limits();

    // Fill every present rule, a /128 first, a /0 second and a catch-all of VRF 5 last
    prefix_pool(src_pool, 1, 1);
    prefix_pool(dst_pool, 2, 5);
    first = empty_set(random_action());
    r = any_rule(random_action());
    r.dst = make_prefix(host_addr, 128);
    first.rules[host_rule] = r;
    r = vrf_rule(2, random_action());
    r.dport_lo = 16'd0;
    r.dport_hi = 16'd1023;
    first.rules[zero_rule] = r;
    for (int unsigned n = 2; n < slots - 1; n++)
      first.rules[present_index(n)] = pool_rule(src_pool, dst_pool);
    first.rules[last_rule] = vrf_rule(5, random_action());
    note($sformatf("loading %0d rules, indices %0d to %0d", first.count(), host_rule, last_rule));
    load_set(first, ok);
    if (!ok) return;
    note($sformatf("destination trie words per stage:%s", host.stage_usage(1, 1'b0)));

    // Classify with random gaps and sink backpressure
    reg_read(RegLookups, lookups);
    reg_read(RegBanks, banks);
    first_key = keys_accepted;
    source_from(first);
    source_gap_percent = 20;
    sink_ready_percent = 70;
    note("classifying against the full rule set");
    small_keys_until(first_key, keys / 3);

    // Remove four rules and write rules at absent indices, under traffic
    second = first.clone();
    for (int unsigned n = 2; n < 6; n++) begin
      removed.push_back(present_index(n));
      second.rules[present_index(n)] = null;
    end
    second.default_action = random_action();
    if (BankRules < BankEntries) absent.push_back(BankRules);
    if (Banks < BankCount) absent.push_back(Banks * BankEntries);
    foreach (absent[i]) begin
      r = any_rule(64'hABAB_0000_0000_0000 | 64'(absent[i]));
      push_write(absent_writes, TableAction, absent[i], StagingBits'(r.action), ActionImageBits);
      push_write(absent_writes, TableRule, absent[i], rule_image(r, 1'b1), RuleImageBits);
    end
    note($sformatf(
         "FLIP under traffic: 4 rules removed, %0d catch-all rules at absent indices", absent.size()
         ));
    small_update(second, absent_writes, ok);
    if (!ok) return;
    foreach (absent[i]) begin
      table_read(TableRuleValid, absent[i], 1, readback);
      check(readback[1:0] == 2'b00, $sformatf(
            "RULE_VALID of absent rule %0d reads %0b", absent[i], readback[1:0]));
    end
    expect_status(0, "absent rule writes");
    small_keys_until(first_key, 2 * keys / 3);

    // Add rules at the freed indices, ahead of older ones, under heavy backpressure
    third = second.clone();
    foreach (removed[i]) third.rules[removed[i]] = pool_rule(src_pool, dst_pool);
    r = any_rule(random_action());
    r.dst = make_prefix(host_addr ^ 128'h1, 128);
    r.next_hdr_value = 8'd6;
    r.next_hdr_mask = 8'hFF;
    third.rules[added_rule] = r;
    third.default_action = random_action();
    added_hits = rule_hits[added_rule];
    source_from(second);
    source_from(third, 1'b1);
    sink_ready_percent = 30;
    note("FLIP under traffic: 4 rules added at the freed indices, sink ready 30 percent");
    small_update(third, no_writes, ok);
    if (!ok) return;
    sink_ready_percent = 70;
    source_from(third);
    small_keys_until(first_key, keys);
    stop_source();
    wait_results();

    // Report and check the corners
    checked = keys_accepted - first_key;
    added_hits = rule_hits[added_rule] - added_hits;
    note($sformatf("small_classify: %0d keys checked in %0d cycles", checked, cycle - start_cycle));
    note($sformatf(
         "%0d hits, %0d misses, %0d results in epoch 0, %0d in epoch 1",
         sb_hits,
         sb_results - sb_hits,
         sb_epoch_results[0],
         sb_epoch_results[1]
         ));
    note($sformatf(
         "rule hits: /128 %0d, /0 %0d, last in bank %0d, added /128 %0d",
         rule_hits[host_rule],
         rule_hits[zero_rule],
         rule_hits[last_rule],
         added_hits
         ));
    check(sb_results == checked, $sformatf("%0d results for %0d keys", sb_results, checked));

    // Count only banks that are present
    begin
      logic [31:0] lookups_end;
      logic [31:0] banks_end;
      reg_read(RegLookups, lookups_end);
      reg_read(RegBanks, banks_end);
      lookups = lookups_end - lookups;
      banks   = banks_end - banks;
    end
    note($sformatf("LOOKUPS moved by %0d, BANKS by %0d", lookups, banks));
    check(lookups == 32'(checked), "LOOKUPS did not count every key");
    check(banks > 0 && banks <= lookups * Banks, "BANKS counted banks that are not present");
    check(sb_hits > 0 && sb_hits < sb_results, "no hit or no miss among the results");
    check(sb_epoch_results[0] > 0 && sb_epoch_results[1] > 0, "an epoch saw no key");
    check(rule_hits[host_rule] > 0, "the /128 rule never hit");
    check(rule_hits[zero_rule] > 0, "the /0 rule never hit");
    check(rule_hits[last_rule] > 0, "the last rule of the bank never hit");
    check(added_hits > 0, "the /128 rule added under traffic never hit");
  endtask
