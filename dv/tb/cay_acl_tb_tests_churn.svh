// Changes at capacity

  // Change counts
  int unsigned churn_committed = 0;
  int unsigned churn_rejected = 0;
  int unsigned churn_why[string];

  function automatic void churn_reject(string what, string reason);
    string kind = reason;
    churn_rejected++;

    // Count by kind, up to the first figure
    for (int i = 0; i < reason.len(); i++) begin
      if (reason[i] >= "0" && reason[i] <= "9") begin
        kind = reason.substr(0, i - 1);
        break;
      end
    end
    if (!churn_why.exists(kind)) begin
      churn_why[kind] = 0;
      note($sformatf("%s rejected: %s", what, reason));
    end
    churn_why[kind]++;
  endfunction

  function automatic void churn_summary();
    note($sformatf("changes: %0d committed, %0d rejected", churn_committed, churn_rejected));
    foreach (churn_why[kind]) note($sformatf("rejected %0d times: %s...", churn_why[kind], kind));
  endfunction

  // Run the staged update under traffic and draw keys from the new rules
  task automatic churn_commit(cay_rule_set next);
    cay_axi_write_t ahead[$];
    cay_axi_write_t behind[$];
    host.emit_before_flip(ahead);
    host.emit_after_flip(behind);
    run_update(ahead, behind, next);
    host.flipped();
    source_from(next);
    churn_committed++;
  endtask

  function automatic int free_rule_index(cay_rule_set next);
    int free[$];
    for (int i = 0; i < int'(RuleCount); i++)
      if (!host.current_set.has(i) && !next.has(i)) free.push_back(i);
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size() - 1)];
  endfunction

  // Fill the tries of a capacity shape, the first 2,048 prefixes in rules
  task automatic churn_load(int unsigned shape, bit both, ref cay_shape_source source[2],
                            ref cay_prefix_t live[2][$], output bit ok);
    cay_rule_set set = empty_set(random_action());
    for (int d = 0; d < 2; d++) begin
      source[d] = new(shape);
      if (d == 0 && !both) continue;
      while (live[d].size() < 8192) live[d].push_back(source[d].draw());
      set.extra_prefixes[d] = live[d];
    end
    for (int unsigned i = 0; i < RuleCount; i++) begin
      cay_raw_rule r = any_rule(random_action());
      r.dst = live[1][i];
      if (both) r.src = live[0][(i * 7) % 8192];
      set.rules[i] = r;
    end
    note($sformatf("capacity shape %0d (%s): 8192 destination prefixes, %0d source, %0d rules",
                   shape, source[1].name(), both ? 8192 : 0, set.count()));
    load_initial(set, ok);
    if (!ok) return;
    for (int d = both ? 0 : 1; d < 2; d++)
      note($sformatf("%s words per stage 1-15:%s", host.field_name(d), host.stage_usage(d, 1'b0)));
  endtask

  function automatic void churn_free_words(bit both);
    for (int d = both ? 0 : 1; d < 2; d++)
      note($sformatf("%s free words per stage 1-15:%s", host.field_name(d), host.stage_free(d, 1'b0)));
  endfunction

  // Single-prefix deletes and adds near 8,192 prefixes, each with its rules
  task automatic test_churn();
    int unsigned shape;
    int unsigned changes;
    cay_shape_source source[2];
    cay_prefix_t live[2][$];
    cay_prefix_t gone[2][$];
    bit both;
    bit ok;
    longint unsigned start = cycle;
    longint unsigned words = 0;
    longint unsigned labels = 0;

    wait_ready();
    if (!$value$plusargs("SHAPE=%d", shape)) shape = 0;
    if (!$value$plusargs("CHANGES=%d", changes)) changes = 200;

    // Fill the source trie too only when asked, because it doubles the load time
    both = SrcTrieEn && $test$plusargs("BOTH");
    churn_load(shape, both, source, live, ok);
    if (!ok) return;
    source_from(host.current_set);
    source_gap_percent = 0;
    sink_ready_percent = 80;
    source_on = 1'b1;
    wait_cycles(300);

    for (int unsigned n = 0; n < changes; n++) begin
      int d = both ? $urandom_range(1) : 1;
      cay_rule_set next = host.current_set.clone();
      cay_prefix_t changed;
      bit add = live[d].size() < 8188 || (live[d].size() < 8192 && $urandom_range(1));
      int pick = -1;
      string what;
      string reason;

      if (add) begin
        int index;
        if (gone[d].size() != 0 && $urandom_range(1)) begin
          pick = $urandom_range(gone[d].size() - 1);
          changed = gone[d][pick];
        end else begin
          changed = source[d].draw();
        end
        next.extra_prefixes[d].push_back(changed);

        // Reference it from a rule at a free index
        index = free_rule_index(next);
        if (index >= 0) begin
          cay_raw_rule r = any_rule(random_action());
          if (d == 1) begin
            r.dst = changed;
            if (both) r.src = live[0][$urandom_range(live[0].size() - 1)];
          end else begin
            r.src = changed;
            r.dst = live[1][$urandom_range(live[1].size() - 1)];
          end
          next.rules[index] = r;
        end
      end else begin
        int k = $urandom_range(live[d].size() - 1);
        changed = live[d][k];
        next.extra_prefixes[d].delete(k);

        // Delete the rules that reference it
        for (int i = 0; i < int'(RuleCount); i++) begin
          if (!next.has(i)) continue;
          if (prefix_equal(d ? next.rules[i].dst : next.rules[i].src, changed)) next.rules[i] = null;
        end
      end
      what = $sformatf("change %0d, %s %s prefix %s", n, text_if(add, "add", "delete"), host.field_name(d),
                       prefix_string(changed));

      if (!host.stage(next, reason)) begin
        churn_reject(what, reason);
        continue;
      end
      words += host.trie_words_written;
      labels += host.labels_changed;
      churn_commit(next);
      if (add) begin
        live[d].push_back(changed);
        if (pick >= 0) gone[d].delete(pick);
      end else begin
        live[d] = next.extra_prefixes[d];
        gone[d].push_back(changed);
      end
      if (n % 20 == 19)
        note($sformatf("%0d changes, %0d committed, %0d rejected, %0d destination prefixes",
                       n + 1, churn_committed, churn_rejected, live[1].size()));
    end

    wait_cycles(300);
    stop_source();
    wait_results();
    churn_summary();
    note($sformatf("%0.1f new trie words and %0.1f labels per committed change, %0d cycles",
                   real'(words) / (churn_committed + 1e-9), real'(labels) / (churn_committed + 1e-9),
                   cycle - start));
    churn_free_words(both);
    check(churn_committed > 0, "no change committed");
  endtask

  // Re-encode the subtrees of about 1,000 prefixes in a full trie
  task automatic test_reencode_full();
    cay_shape_source source[2];
    cay_prefix_t live[2][$];
    cay_prefix_t roots[$];
    cay_axi_write_t ahead[$];
    cay_axi_write_t behind[$];
    int unsigned below = 0;
    int unsigned slots;
    string reason;
    bit ok;
    longint unsigned start_cycle;
    longint unsigned start_keys;
    longint unsigned cycles;
    longint unsigned keys;

    wait_ready();
    churn_load(0, 1'b0, source, live, ok);
    if (!ok) return;

    // Take /40 subtrees until they hold 1,000 prefixes
    foreach (live[1][i]) begin
      if (live[1][i].len != 40 || below >= 1000) continue;
      roots.push_back(live[1][i]);
      foreach (live[1][k])
        if (live[1][k].len > 40 && prefix_covers(live[1][i], live[1][k].addr)) below++;
    end
    note($sformatf("re-encode below %0d /40 prefixes, %0d prefixes in their subtrees", roots.size(),
                   below));
    ok = host.reencode_below(1, roots, SchemeExclusive, reason);
    if (!ok) begin
      note($sformatf("exclusive re-encode rejected (%s), trying basic", reason));
      ok = host.reencode_below(1, roots, SchemeBasic, reason);
    end
    check(ok, {"re-encode rejected: ", reason});
    if (!ok) return;
    host.emit_before_flip(ahead);
    host.emit_after_flip(behind);
    slots = count_slots(ahead) + count_slots(behind);
    note($sformatf("re-encode: %0d labels changed, %0d trie words, %0d writes before the FLIP, %0d after, %0d slots",
                   host.labels_changed, host.trie_words_written, ahead.size(), behind.size(), slots));
    check(host.labels_changed >= 1000, "fewer than 1,000 labels changed");
    check(host.trie_words_written == 0, "the re-encode wrote trie words");

    // Commit under full-rate traffic with the sink always ready
    source_from(host.current_set);
    source_gap_percent = 0;
    sink_ready_percent = 100;
    source_on = 1'b1;
    wait_cycles(200);
    start_cycle = cycle;
    start_keys = keys_accepted;
    run_update(ahead, behind, host.next_set);
    host.flipped();
    cycles = cycle - start_cycle;
    keys = keys_accepted - start_keys;
    note($sformatf("re-encode committed: %0d cycles, %0d keys, %0d slots", cycles, keys, slots));
    check(keys + slots + 2 >= cycles,
          $sformatf("%0d keys in %0d cycles with %0d slots: keys stalled beyond their slots", keys,
                    cycles, slots));
    wait_cycles(300);
    stop_source();
    wait_results();
    churn_free_words(1'b0);
  endtask

  // Rule modifications and moves with 2,040 of 2,048 entries used
  task automatic test_rule_churn();
    cay_prefix_t src_pool[$];
    cay_prefix_t dst_pool[$];
    cay_rule_set set;
    int unsigned ops;
    int unsigned modified = 0;
    int unsigned moved = 0;
    int used[$];
    bit ok;

    wait_ready();
    if (!$value$plusargs("OPS=%d", ops)) ops = 200;

    // Mostly rules on distinct /64s, with a broad rule every eighth index
    shallow_pool(src_pool, SrcTrieEn ? 400 : 1, 16'h2001);
    shallow_pool(dst_pool, 2200, 16'h2400);
    set = empty_set(random_action());
    for (int i = 0; i < int'(RuleCount); i++) used.push_back(i);
    used.shuffle();
    for (int k = 0; k < 2040; k++) begin
      int i = used[k];
      cay_raw_rule r = random_rule(src_pool, dst_pool);
      r.dst = dst_pool[i % dst_pool.size()];
      if (i % 8 == 0) r.dst = make_prefix(dst_pool[i % dst_pool.size()].addr, 32);
      set.rules[i] = r;
    end
    note($sformatf("%0d rules, %0d free entries", set.count(), RuleCount - set.count()));
    load_initial(set, ok);
    if (!ok) return;
    source_from(set);
    source_gap_percent = 0;
    sink_ready_percent = 80;
    source_on = 1'b1;
    wait_cycles(300);

    for (int unsigned n = 0; n < ops; n++) begin
      int from;
      int placed;
      bit modify = $urandom_range(1);
      string reason;
      string what;
      do from = $urandom_range(RuleCount - 1); while (!host.current_set.has(from));
      if (modify) begin
        cay_raw_rule r = host.current_set.rules[from].clone();
        r.action = random_action();
        if ($urandom_range(1)) pick_ports(r.dport_lo, r.dport_hi);
        if ($urandom_range(3) == 0) r.next_hdr_mask = 8'h00;
        what = $sformatf("op %0d, modify rule %0d", n, from);
        ok = host.modify_rule(from, r, placed, reason);
      end else begin
        int target;
        do target = $urandom_range(RuleCount - 1); while (!host.current_set.has(target));
        what = $sformatf("op %0d, move rule %0d above rule %0d", n, from, target);
        ok = host.move_rule(from, target, placed, reason);
      end
      if (!ok) begin
        churn_reject(what, reason);
        continue;
      end
      if (modify) modified++;
      else moved++;
      churn_commit(host.next_set);
      if (n % 40 == 39)
        note($sformatf("%0d operations, %0d modified, %0d moved, %0d rejected", n + 1, modified,
                       moved, churn_rejected));
    end

    wait_cycles(300);
    stop_source();
    wait_results();
    note($sformatf("%0d modifications and %0d moves committed, %0d rules valid", modified, moved,
                   host.current_set.count()));
    churn_summary();
    check(modified > 0 && moved > 0, "no modification or no move committed");
  endtask

  task automatic run_churn_test(string name);
    case (name)
      "churn": test_churn();
      "reencode_full": test_reencode_full();
      "rule_churn": test_rule_churn();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
