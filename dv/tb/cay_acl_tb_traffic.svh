// Key source, result sink and scoreboard

  // Source controls
  bit source_on = 1'b0;
  int unsigned source_gap_percent = 0;
  int unsigned source_outside_percent = 15;
  int unsigned source_random_percent = 5;
  cay_raw_rule source_rules[$];
  cay_key_t key_script[$];
  bit [15:0] next_tag = '0;

  // Source figures
  longint unsigned keys_accepted = 0;
  longint unsigned key_blocked_cycles = 0;
  longint unsigned ready_low_cycles = 0;
  longint unsigned slot_cycle = 0;
  longint unsigned slot_accepted = 0;
  longint unsigned keys_since_reset = 0;
  longint unsigned first_accept_cycle = 0;
  longint unsigned first_ready_cycle = 0;
  bit ready_seen = 1'b0;

  // Rule sets to switch to at the next slot
  bit slot_swap_pending = 1'b0;
  cay_rule_set slot_swap_set[2];

  // Sink controls
  int unsigned sink_ready_percent = 100;
  bit sink_stall = 1'b0;

  // Scoreboard state
  typedef struct {
    cay_key_t        key;
    longint unsigned accept_cycle;
    longint unsigned order;
    bit              epoch;
    int unsigned     flip_id;
    cay_rule_set     sets[2];
  } sb_entry_t;

  sb_entry_t sb_queue[$];
  cay_rule_set sb_set[2];
  cay_rule_set sb_next_set;
  bit sb_epoch = 1'b0;
  int unsigned sb_flip_id = 0;
  int unsigned sb_flip_count = 0;
  bit sb_flip_cancelled[int unsigned];
  bit sb_flip_seen_new[int unsigned];
  longint unsigned sb_flip_push_cycle = 0;
  cay_ref_model sb_model;

  // Scoreboard figures
  longint unsigned sb_results = 0;
  longint unsigned sb_hits = 0;
  longint unsigned sb_mismatches = 0;
  longint unsigned sb_latency_checked = 0;
  longint unsigned sb_latency_min = '1;
  longint unsigned sb_latency_max = 0;
  longint unsigned sb_last_handshake = 0;
  longint unsigned sb_epoch_results[2];
  longint unsigned sb_order = 0;
  longint unsigned sb_model_banks = 0;
  longint unsigned rule_hits[RuleCount];
  bit sb_quiet_mismatch = 1'b0;

  // Sink state
  bit result_waiting = 1'b0;
  longint unsigned result_first_cycle = 0;
  cay_result_t result_held;

  function automatic void tb_init();
    sb_model = new();
    sb_set[0] = empty_set(64'd0);
    sb_set[1] = empty_set(64'd0);
    sb_next_set = null;
    key_valid = 1'b0;
    key = '0;
    result_ready = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    awaddr = '0;
    wdata = '0;
    bready = 1'b1;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b1;
  endfunction

  // Forget everything in flight, for a reset
  function automatic void sb_reset();
    sb_queue.delete();
    sb_set[0] = empty_set(64'd0);
    sb_set[1] = empty_set(64'd0);
    sb_next_set = null;
    sb_epoch = 1'b0;
    sb_flip_id = 0;
    result_waiting = 1'b0;
    slot_armed = 1'b0;
    keys_since_reset = 0;
    ready_seen = 1'b0;
    foreach (rule_hits[i]) rule_hits[i] = 0;
  endfunction

  // Next epoch's rule set, taken when the FLIP write is accepted
  function automatic void sb_prepare_flip(cay_rule_set next);
    sb_next_set = next.clone();
  endfunction

  function automatic void sb_flip_pushed();
    sb_flip_count++;
    sb_flip_id = sb_flip_count;
    sb_flip_push_cycle = cycle;
    if (sb_next_set != null) sb_set[!sb_epoch] = sb_next_set;
    else sb_set[!sb_epoch] = sb_set[sb_epoch];
    sb_next_set = null;
  endfunction

  // ENGINE has shown the new epoch
  function automatic void sb_flip_confirmed();
    if (sb_flip_id == 0) fail("epoch moved without a FLIP pushed");
    sb_epoch = !sb_epoch;
    sb_flip_id = 0;
  endfunction

  // The FLIP was discarded
  function automatic void sb_flip_cancelled_now();
    if (sb_flip_id != 0) sb_flip_cancelled[sb_flip_id] = 1'b1;
    sb_flip_id = 0;
  endfunction

  // Change the rules of both epochs for keys accepted from now on
  function automatic void sb_replace_sets(cay_rule_set set0, cay_rule_set set1);
    sb_set[0] = set0;
    sb_set[1] = set1;
  endfunction

  function automatic void sb_accept(cay_key_t accepted);
    sb_entry_t entry;
    entry.key = accepted;
    entry.accept_cycle = cycle;
    entry.order = sb_order++;
    entry.epoch = sb_epoch;
    entry.flip_id = sb_flip_id;
    entry.sets[0] = sb_set[0];
    entry.sets[1] = sb_set[1];
    sb_queue.push_back(entry);

    // Add the banks that the model's class table enables, in banks present
    sb_model_banks += $countones(sb_set[sb_epoch].bank_mask(accepted)
                                 & BankCount'((64'(1) << Banks) - 1));
  endfunction

  function automatic string result_text(cay_result_t r);
    return $sformatf("tag %04h hit %0d rule %0d action %016h epoch %0d", r.tag, r.hit, r.rule,
                     r.action, r.epoch);
  endfunction

  function automatic string key_text(cay_key_t k);
    return $sformatf("vrf %0d src %032h dst %032h nh %0d sp %0d dp %0d flags %02h dscp %0d",
                     k.vrf, k.src_addr, k.dst_addr, k.next_hdr, k.src_port, k.dst_port,
                     k.tcp_flags, k.dscp);
  endfunction

  function automatic void sb_result(cay_result_t seen, longint unsigned first_cycle);
    sb_entry_t entry;
    cay_result_t expected;
    bit epoch;
    longint unsigned latency;

    if (sb_queue.size() == 0) begin
      fail($sformatf("result with no key in flight: %s", result_text(seen)));
      return;
    end
    entry = sb_queue.pop_front();
    sb_results++;

    // Check order, loss and duplication
    if (seen.tag != entry.key.tag) begin
      fail($sformatf("result tag %04h where key tag %04h was next (lost, duplicated or reordered)",
                     seen.tag, entry.key.tag));
    end

    // Check the key's epoch
    epoch = entry.epoch;
    if (entry.flip_id == 0 || sb_flip_cancelled.exists(entry.flip_id)) begin
      if (seen.epoch != entry.epoch)
        fail($sformatf("tag %04h accepted in epoch %0d but classified in epoch %0d", seen.tag,
                       entry.epoch, seen.epoch));
    end else if (seen.epoch != entry.epoch) begin
      epoch = seen.epoch;
      sb_flip_seen_new[entry.flip_id] = 1'b1;
    end else if (sb_flip_seen_new.exists(entry.flip_id)) begin
      fail($sformatf("tag %04h went back to epoch %0d after the new epoch was seen", seen.tag,
                     seen.epoch));
    end
    sb_epoch_results[epoch]++;

    // Compare with the reference model
    expected = sb_model.predict(entry.sets[epoch], entry.key, epoch);
    expected.tag = entry.key.tag;
    if (expected.hit) begin
      sb_hits++;
      rule_hits[expected.rule]++;
    end
    if (seen.hit !== expected.hit || seen.rule !== expected.rule || seen.action !== expected.action
        || seen.epoch !== expected.epoch) begin
      sb_mismatches++;
      if (!sb_quiet_mismatch || sb_mismatches <= 5)
        fail($sformatf("mismatch, key %s: expected %s, seen %s", key_text(entry.key),
                       result_text(expected), result_text(seen)));
      else error_count++;
    end

    // Check latency, exact whenever the queue was empty
    latency = first_cycle - entry.accept_cycle;
    if (latency < Latency) fail($sformatf("tag %04h latency %0d below %0d", seen.tag, latency, Latency));
    if (sb_last_handshake < entry.accept_cycle + Latency) begin
      sb_latency_checked++;
      if (latency != Latency)
        fail($sformatf("tag %04h latency %0d with an empty result queue", seen.tag, latency));
    end
    if (latency < sb_latency_min) sb_latency_min = latency;
    if (latency > sb_latency_max) sb_latency_max = latency;
    sb_last_handshake = cycle;
  endfunction

  function automatic void sb_report();
    note($sformatf("scoreboard: %0d results (%0d hits), %0d mismatches, %0d still in flight",
                   sb_results, sb_hits, sb_mismatches, sb_queue.size()));
    if (sb_results > 0)
      note($sformatf("latency: min %0d, max %0d, %0d results checked at exactly %0d", sb_latency_min,
                     sb_latency_max, sb_latency_checked, Latency));
  endfunction

  // Key source
  always @(posedge clk) begin : key_source
    if (!rst_n) begin
      if (key_ready) fail("key_ready_o high in reset");
    end else begin
      if (!key_ready) ready_low_cycles++;
      if (slot_armed && !key_ready) begin
        slot_armed = 1'b0;
        slot_cycle = cycle;
        slot_accepted = keys_accepted;
        if (slot_swap_pending) begin
          sb_set[0] = slot_swap_set[0];
          sb_set[1] = slot_swap_set[1];
          slot_swap_pending = 1'b0;
        end
      end
      if (!ready_seen && (awready || wready || arready || key_ready)) begin
        ready_seen = 1'b1;
        first_ready_cycle = cycle;
      end
      if (key_valid && key_ready) begin
        if (keys_since_reset == 0) first_accept_cycle = cycle;
        sb_accept(key);
        keys_accepted++;
        keys_since_reset++;
      end
      if (key_valid && !key_ready) key_blocked_cycles++;
    end

    // Hold an offered key until it is taken
    if (!(key_valid && !(rst_n && key_ready))) begin
      if (key_script.size() > 0) begin
        automatic cay_key_t next = key_script.pop_front();
        next.tag = next_tag++;
        key <= next;
        key_valid <= 1'b1;
      end else if (source_on && $urandom_range(99) >= source_gap_percent) begin
        key <= make_key();
        key_valid <= 1'b1;
      end else begin
        key_valid <= 1'b0;
      end
    end
  end

  // Result sink
  always @(posedge clk) begin : result_sink
    if (!rst_n) begin
      if (result_valid) fail("result_valid_o high in reset");
      result_waiting = 1'b0;
    end else if (result_valid) begin
      automatic longint unsigned first = result_waiting ? result_first_cycle : cycle;
      if (result_waiting && result !== result_held)
        fail("result_o changed while waiting for ready");
      if (result_ready) begin
        sb_result(result, first);
        result_waiting = 1'b0;
      end else begin
        result_waiting = 1'b1;
        result_first_cycle = first;
        result_held = result;
      end
    end else if (result_waiting) begin
      fail("result_valid_o fell without a handshake");
      result_waiting = 1'b0;
    end
    result_ready <= !sink_stall && ($urandom_range(99) < sink_ready_percent);
  end

  // Wait until every accepted key has its result
  task automatic wait_results(int unsigned limit = 200000);
    longint unsigned start = cycle;
    while ((sb_queue.size() > 0 || key_valid || key_script.size() > 0) && cycle - start < limit)
      @(posedge clk);
    check(sb_queue.size() == 0 && !key_valid,
          $sformatf("%0d results still missing after %0d cycles", sb_queue.size(), limit));
  endtask

  task automatic stop_source();
    source_on = 1'b0;
    while (key_valid) @(posedge clk);
  endtask

  // Throughput window
  longint unsigned window_cycles;
  longint unsigned window_keys;
  longint unsigned window_blocked;

  task automatic measure_window(int unsigned cycles);
    longint unsigned keys_start;
    longint unsigned blocked_start;
    @(posedge clk);
    keys_start = keys_accepted;
    blocked_start = key_blocked_cycles;
    repeat (cycles) @(posedge clk);
    window_cycles = cycles;
    window_keys = keys_accepted - keys_start;
    window_blocked = key_blocked_cycles - blocked_start;
  endtask
