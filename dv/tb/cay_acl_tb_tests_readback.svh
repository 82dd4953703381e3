// Read-back valid tests

  localparam int unsigned ReadbackScratch = 1700;
  localparam int unsigned ReadStepsLimit = 400;

  // Cycles watched for a capture that must leave read-back valid clear, well past the bound of
  // 45 cycles from the slot to the capture
  localparam int unsigned CaptureWatch = 160;

  // One table entry that a READ names
  typedef struct {
    cay_table_e  table_id;
    int unsigned index;
    int unsigned bits;
  } read_target_t;

  // Read-back valid at the start of each execute cycle, filled by watch_engine
  bit engine_valid_at[longint unsigned];

  // Rule wins of the keys accepted so far, and their values at each slot
  typedef logic [3:0][31:0] win_counts_t;
  int unsigned win_rules[4] = '{5, 6, 9, 12};
  bit count_wins = 1'b0;
  win_counts_t wins_now = '0;
  win_counts_t slot_wins[$];
  longint unsigned slot_cycles[$];
  longint unsigned key_gap_cycles = 0;

  always @(posedge clk) begin : win_counter
    if (rst_n && count_wins) begin
      if (!key_valid) key_gap_cycles++;
      if (!key_ready) begin
        slot_cycles.push_back(cycle);
        slot_wins.push_back(wins_now);
      end else if (key_valid) begin
        automatic cay_result_t predicted = sb_model.predict(sb_set[sb_epoch], key, sb_epoch);
        foreach (win_rules[i])
          if (predicted.hit && int'(predicted.rule) == win_rules[i]) wins_now[i] = wins_now[i] + 1;
      end
    end
  end

  function automatic logic [63:0] target_image(read_target_t target);
    logic [63:0] image = {$urandom(), $urandom()};
    if (target.bits < 64) image &= (64'(1) << target.bits) - 1;
    return image;
  endfunction

  function automatic string target_name(read_target_t target);
    return $sformatf("%s %0d", target.table_id.name(), target.index);
  endfunction

  function automatic logic [31:0] read_word(read_target_t target);
    return cmd_word(OpRead, target.table_id, target.index, 1'b0);
  endfunction

  // Read ENGINE in every cycle, the reads accepted in cycles first to first + count - 1
  task automatic watch_engine(longint unsigned first, int unsigned count);
    int unsigned ids[$];
    logic [31:0] value;
    logic [1:0] resp;
    longint unsigned executed;
    engine_valid_at.delete();
    for (int unsigned i = 0; i < count; i++) ids.push_back(axi_read_push(RegEngine, first + i));
    foreach (ids[i]) begin
      wait_read(ids[i], value, resp);
      check(resp == RespOkay, $sformatf("ENGINE read answered %0d", resp));
      check(read_taken_at[ids[i]] == first + i,
            $sformatf("ENGINE read meant for cycle %0d taken in %0d", first + i,
                      read_taken_at[ids[i]]));
      executed = read_exec_cycle.exists(ids[i]) ? read_exec_cycle[ids[i]] :
          read_taken_at[ids[i]] + 1;
      engine_valid_at[executed] = value[EngineReadback];
    end
  endtask

  // First watched cycle from first to last with read-back valid set, or zero
  function automatic longint unsigned first_valid(longint unsigned first, longint unsigned last);
    for (longint unsigned t = first; t <= last; t++)
      if (engine_valid_at.exists(t) && engine_valid_at[t]) return t;
    return 0;
  endfunction

  // Check read-back valid over watched cycles first to last, cycles given from base
  function automatic bit valid_span(longint unsigned base, longint unsigned first,
                                    longint unsigned last, bit expected, string what);
    for (longint unsigned t = first; t <= last; t++) begin
      if (!engine_valid_at.exists(t)) begin
        fail($sformatf("%s: no ENGINE read executed in cycle c+%0d", what, t - base));
        return 1'b0;
      end
      if (engine_valid_at[t] != expected) begin
        fail($sformatf({"%s: read-back valid %0b at the start of cycle c+%0d, expected %0b ",
                        "from c+%0d to c+%0d"}, what, engine_valid_at[t], t - base, expected,
                       first - base, last - base));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Follow the read steps for a pushed READ: its response, read-back valid, READBACK 0 and 1
  task automatic follow_read_steps(int unsigned id, string what, output logic [63:0] data,
                                   output bit valid);
    logic [31:0] engine;
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] resp;
    longint unsigned start;
    data  = '0;
    valid = 1'b0;
    wait_write(id, resp);
    check(resp == RespOkay, $sformatf("%s: READ answered %0d", what, resp));
    start = cycle;
    do reg_read(RegEngine, engine);
    while (!engine[EngineReadback] && cycle - start < ReadStepsLimit);
    if (!engine[EngineReadback]) begin
      fail($sformatf("%s: read-back valid still clear %0d cycles after the READ's response (ENGINE 0x%02h)",
                     what, cycle - start, engine));
      return;
    end
    valid = 1'b1;
    reg_read(RegReadbackBase, low);
    reg_read(RegReadbackBase + 12'd4, high);
    data = {high, low};
  endtask

  // Push one READ and check the data that the read steps return
  task automatic read_own_data(read_target_t target, logic [63:0] expected, string what);
    logic [63:0] data;
    bit valid;
    follow_read_steps(axi_push(RegCmd, read_word(target)), what, data, valid);
    if (valid)
      check(data == expected, $sformatf("%s: READ of %s returned 0x%016h, expected 0x%016h", what,
                                        target_name(target), data, expected));
  endtask

  // Write a fresh image into an entry and return it
  task automatic refresh_entry(read_target_t target, output logic [63:0] image);
    image = target_image(target);
    table_write(target.table_id, target.index, StagingBits'(image), target.bits);
  endtask

  // Time the capture of a lone READ from an idle engine, in cycles from its acceptance
  task automatic time_capture(read_target_t target, output int unsigned delay);
    longint unsigned edge_at;
    longint unsigned rise;
    logic [1:0] resp;
    int unsigned id;
    wait_engine_idle();
    wait_reads_idle();
    edge_at = cycle + 4;
    id = axi_push_at(edge_at, RegCmd, read_word(target));
    watch_engine(edge_at + 1, 2 * SlotHoldCycles + 40);
    wait_write(id, resp);
    check(write_taken_cycle[id] == edge_at, $sformatf("lone READ meant for cycle %0d taken in %0d",
                                                      edge_at, write_taken_cycle[id]));
    rise = first_valid(edge_at + 2, edge_at + 2 * SlotHoldCycles + 40);
    delay = 0;
    if (rise == 0) begin
      fail($sformatf("read-back valid never set after a lone READ of %s", target_name(target)));
      return;
    end
    void'(valid_span(edge_at, rise, edge_at + 2 * SlotHoldCycles + 40, 1'b1,
                     $sformatf("lone READ of %s", target_name(target))));
    delay = int'(rise - 1 - edge_at);
    check(delay <= 5 + 45,
          $sformatf("READ of %s captured in cycle c+%0d, past 45 cycles from its slot in c+5",
                    target_name(target), delay));
    note($sformatf("lone READ of %s accepted in cycle c is captured in cycle c+%0d",
                   target_name(target), delay));
  endtask

  // Two READs close together, the read steps followed for the second
  task automatic test_readback_two_reads();
    read_target_t firsts[4];
    read_target_t seconds[4];
    logic [63:0] first_image;
    logic [63:0] second_image;
    logic [63:0] data;
    logic [31:0] status;
    int unsigned offsets[$];
    int unsigned delay;
    int unsigned first_id;
    int unsigned second_id;
    int unsigned trials = 0;
    int unsigned sorted[3] = '{0, 0, 0};
    longint unsigned edge_at;
    bit valid;

    wait_ready();
    firsts[0]  = '{TableAction, ReadbackScratch, ActionImageBits};
    seconds[0] = '{TableAction, ReadbackScratch + 1, ActionImageBits};
    firsts[1]  = '{TableClass, 3, ClassImageBits};
    seconds[1] = '{TableAction, ReadbackScratch + 2, ActionImageBits};
    firsts[2]  = '{TableAction, ReadbackScratch + 3, ActionImageBits};
    seconds[2] = '{TableDefaultAction, 0, ActionImageBits};
    firsts[3]  = '{TableDefaultMask, 0, MaskImageBits};
    seconds[3] = '{TableClass, 9, ClassImageBits};

    // Offer keys in every cycle, all ready
    source_rules.delete();
    source_random_percent = 100;
    source_gap_percent = 0;
    sink_ready_percent = 100;
    source_on = 1'b1;
    wait_cycles(100);

    foreach (firsts[p]) begin
      note($sformatf("READ of %s, then READ of %s", target_name(firsts[p]),
                     target_name(seconds[p])));
      time_capture(firsts[p], delay);
      if (delay == 0) continue;

      // Push the second READ 0, 1 and 2 cycles behind, then around the first capture
      offsets = '{1, 2, 3, 6, 11, 21, 31, 41};
      for (int d = -2; d <= 5; d++) begin
        int offset = int'(delay) - 1 + d;
        bit listed = 1'b0;
        foreach (offsets[i]) listed |= offsets[i] == offset;
        if (offset >= 1 && !listed) offsets.push_back(offset);
      end
      offsets.sort();
      foreach (offsets[i]) begin
        int unsigned offset = offsets[i];
        string what;
        int unsigned regime = (offset + 1 < delay) ? 0 : (offset + 1 == delay) ? 1 : 2;
        what = $sformatf("%s then %s, second pushed %0d cycles behind", target_name(firsts[p]),
                         target_name(seconds[p]), offset);
        refresh_entry(firsts[p], first_image);
        do refresh_entry(seconds[p], second_image);
        while (second_image == first_image);
        wait_engine_idle();
        wait_reads_idle();

        edge_at = cycle + 4;
        first_id = axi_push_at(edge_at, RegCmd, read_word(firsts[p]));
        second_id = axi_push_at(edge_at + offset, RegCmd, read_word(seconds[p]));
        follow_read_steps(second_id, what, data, valid);
        check(write_taken_cycle[first_id] == edge_at
              && write_taken_cycle[second_id] == edge_at + offset,
              $sformatf("%s: READs taken in cycles %0d and %0d, meant for %0d and %0d", what,
                        write_taken_cycle[first_id], write_taken_cycle[second_id], edge_at,
                        edge_at + offset));
        if (valid && data == first_image)
          fail($sformatf("%s: READBACK holds the first READ's image 0x%016h, expected 0x%016h",
                         what, data, second_image));
        else if (valid)
          check(data == second_image, $sformatf("%s: READBACK 0x%016h, expected 0x%016h", what,
                                                data, second_image));
        sorted[regime]++;
        trials++;
      end
    end
    note($sformatf("%0d READ pairs: %0d pushed before the first capture, %0d in its cycle, %0d after",
                   trials, sorted[0], sorted[1], sorted[2]));
    check(sorted[0] > 0 && sorted[1] > 0 && sorted[2] > 0,
          "the offsets did not cover the first capture");

    stop_source();
    wait_results();
    read_status(status);
    check(status == 0, $sformatf("STATUS 0x%02h at the end", status));
  endtask

  // Back-to-back READ-clears under keys, then a READ of one counter
  task automatic test_readback_counter_clears();
    cay_rule_set set;
    cay_axi_write_t q[$];
    logic [63:0] data;
    logic [31:0] status;
    int unsigned gaps[] = '{0, 1, 2, 3, 8, 20, 45, 90, 140, 250};
    int unsigned order[4];
    int unsigned first_slot;
    int unsigned counted_id;
    int unsigned target;
    int unsigned position;
    int unsigned watched;
    longint unsigned edge_at;
    longint unsigned expected;
    bit valid;

    wait_ready();
    if (!CountersEn) begin
      fail("this build has no counters");
      return;
    end

    // Load rules on VRF 7, 8, 9 and 10
    set = empty_set(64'h0C0C);
    foreach (win_rules[i]) set.rules[win_rules[i]] = vrf_rule(7 + i, 64'(win_rules[i]));
    push_write(q, TableDefaultAction, 0, StagingBits'(set.default_action), ActionImageBits);
    foreach (win_rules[i]) begin
      push_write(q, TableAction, win_rules[i], StagingBits'(set.rules[win_rules[i]].action),
                 ActionImageBits);
      push_write(q, TableRule, win_rules[i], rule_image(set.rules[win_rules[i]], 1'b1),
                 RuleImageBits);
    end
    run_update(q, no_writes, set);

    // Offer keys in every cycle, each winning one rule, the rules drawn 1 : 2 : 3 : 4
    source_rules.delete();
    foreach (win_rules[i])
      for (int unsigned n = 0; n <= i; n++) source_rules.push_back(set.rules[win_rules[i]]);
    source_random_percent = 0;
    source_outside_percent = 0;
    source_gap_percent = 0;
    sink_ready_percent = 100;
    source_on = 1'b1;
    wait_cycles(50);
    count_wins = 1'b1;
    key_gap_cycles = 0;

    foreach (gaps[n]) begin
      foreach (order[i]) order[i] = win_rules[(i + n) % 4];
      position = (n / 2) % 4;
      target = order[position];
      watched = (position + n) % 4;
      wait_engine_idle();
      wait_reads_idle();
      first_slot = slot_cycles.size();

      // Push four READ-clears back to back and the counted READ behind them
      edge_at = cycle + 4;
      foreach (order[i])
        void'(axi_push_at(edge_at + i, RegCmd, cmd_word(OpRead, TableCounter, order[i], 1'b1)));
      counted_id = axi_push_at(edge_at + 4 + gaps[n], RegCmd,
                               cmd_word(OpRead, TableCounter, target, 1'b0));
      follow_read_steps(counted_id, $sformatf("counter %0d read %0d cycles behind four READ-clears",
                                              target, gaps[n]), data, valid);
      wait_engine_idle();

      // Count the target's wins between its clear's slot and the counted READ's slot
      if (slot_cycles.size() != first_slot + 5) begin
        fail($sformatf("round %0d: %0d slots for five READs", n, slot_cycles.size() - first_slot));
        continue;
      end
      expected = slot_wins[first_slot+4][watched] - slot_wins[first_slot+position][watched];
      if (valid)
        check(data == expected,
              $sformatf({"counter %0d READ %0d cycles behind the clears returned %0d, ",
                         "expected %0d ",
                         "(wins from the clear's slot in cycle %0d to the READ's in %0d)"}, target,
                        gaps[n], data, expected, slot_cycles[first_slot+position],
                        slot_cycles[first_slot+4]));
      note($sformatf("clears of %0d %0d %0d %0d, counter %0d read %0d cycles behind: %0d wins",
                     order[0], order[1], order[2], order[3], target, gaps[n], expected));
    end
    count_wins = 1'b0;
    check(key_gap_cycles == 0, $sformatf("no key offered in %0d cycles", key_gap_cycles));

    stop_source();
    wait_results();
    read_status(status);
    check(status == 0, $sformatf("STATUS 0x%02h at the end", status));
  endtask

  // Hold a FLIP in its drain behind a stalled sink, so that the FIFO keeps what is pushed
  task automatic hold_drain(string what);
    logic [31:0] engine;
    bit moved;
    sink_ready_percent = 100;
    sink_stall = 1'b1;
    send_keys(any_rule(0), 16);
    while (key_script.size() > 0 || key_valid) @(posedge clk);
    wait_cycles(Latency + 8);
    reg_write(RegCmd, cmd_word(OpFlip, TableClass, 0, 1'b0));
    wait_flip(moved);
    reg_read(RegEngine, engine);
    check(engine[EngineDrain], $sformatf("%s: ENGINE 0x%02h, no drain pending", what, engine));
  endtask

  // Fill the FIFO with READ A and 63 more commands under a drain, release the drain, refill the
  // place that A leaves and drop READ X at the full FIFO. Returns with A started and X's execute
  // cycle in dropped_at, some 40 cycles ahead of A's capture.
  task automatic drop_at_full_fifo(read_target_t first, bit fill_reads, string what,
                                   output longint unsigned dropped_at);
    cay_axi_write_t q[$];
    logic [31:0] fill_word;
    logic [31:0] free;
    logic [1:0] resp;
    logic [1:0] read_resp;
    longint unsigned start;
    longint unsigned edge_at;
    int unsigned fill_id;

    fill_word = fill_reads ? cmd_word(OpRead, TableAction, ReadbackScratch + 10, 1'b0) :
        cmd_word(OpWrite, TableAction, ReadbackScratch + 10, 1'b0);
    hold_drain(what);
    push_raw_cmd(q, read_word(first));
    for (int unsigned i = 1; i < CmdFifoDepth; i++) push_raw_cmd(q, fill_word);
    push_all_okay(q, what);
    expect_fifo_free(0, $sformatf("%s, 64 commands under the drain", what));

    // Release the sink and wait for A to leave the FIFO
    @(negedge clk);
    sink_stall = 1'b0;
    start = cycle;
    do reg_read(RegFifoFree, free);
    while (free == 0 && cycle - start < 2000);
    check(free == 1, $sformatf("%s: FIFO_FREE %0d once the drain ended, expected 1", what, free));

    // Refill the place, then push X with FIFO_FREE read in its execute cycle
    edge_at = cycle + 3;
    fill_id = axi_push_at(edge_at, RegCmd, fill_word);
    write_beside_read(edge_at + 1, RegCmd,
                      cmd_word(OpRead, TableAction, ReadbackScratch + 11, 1'b0), RegFifoFree, resp,
                      free, read_resp);
    dropped_at = edge_at + 2;
    check(free == 0 && resp == RespSlverr,
          $sformatf("%s: READ X answered %0d with FIFO_FREE %0d, expected SLVERR at zero", what,
                    resp, free));
    wait_write(fill_id, resp);
    check(resp == RespOkay, $sformatf("%s: last fill command answered %0d", what, resp));
  endtask

  // Clear the command errors by the recovery steps, without waiting for the engine
  task automatic clear_command_errors(string what, output logic [31:0] first_status);
    logic [31:0] status;
    int unsigned rounds = 0;
    read_status(status);
    first_status = status;
    while ((status & 32'(CommandErrorMask)) != 0 && rounds < 8) begin
      reg_write(RegStatus, status);
      read_status(status);
      rounds++;
    end
    check((status & 32'(CommandErrorMask)) == 0,
          $sformatf("%s: STATUS 0x%02h after %0d clearing writes", what, status, rounds));
    note($sformatf("%s: STATUS 0x%02h cleared in %0d write(s)", what, first_status, rounds));
  endtask

  // Each way a READ can be lost, then a READ that must return its own data
  task automatic test_readback_lost_reads();
    read_target_t first = '{TableAction, ReadbackScratch, ActionImageBits};
    read_target_t second = '{TableAction, ReadbackScratch + 1, ActionImageBits};
    read_target_t later = '{TableAction, ReadbackScratch + 2, ActionImageBits};
    read_target_t mask = '{TableDefaultMask, 0, MaskImageBits};
    logic [63:0] first_image;
    logic [63:0] second_image;
    logic [63:0] later_image;
    logic [63:0] data;
    logic [31:0] value;
    logic [1:0] resp;
    longint unsigned edge_at;
    longint unsigned rise;
    longint unsigned watch_from;
    int unsigned reset_offsets[] = '{2, 5, 20, 48, 100};
    bit valid;

    wait_ready();
    sink_ready_percent = 100;

    // Drop X at a full FIFO with A, the last READ pushed, started: A's capture sets valid
    note("(a) READ X dropped at a full FIFO, READ A started and WRITEs behind it");
    refresh_entry(first, first_image);
    drop_at_full_fifo(first, 1'b0, "(a) WRITEs behind A", edge_at);
    watch_from = cycle + 2;
    watch_engine(watch_from, CaptureWatch);
    rise = first_valid(watch_from + 1, watch_from + CaptureWatch);
    check(rise != 0, "(a) WRITEs behind A: read-back valid never set by the capture of A");
    check(rise != watch_from + 1, "(a) WRITEs behind A: A captured before the watch began");
    if (rise != 0) begin
      void'(valid_span(edge_at, rise, watch_from + CaptureWatch, 1'b1, "(a) WRITEs behind A"));
      read_pair(data);
      check(data == first_image, $sformatf("(a) READBACK 0x%016h, expected A's 0x%016h", data,
                                           first_image));
    end
    expect_status(32'h9, "(a) overflow with WRITEs discarded");
    refresh_entry(later, later_image);
    read_own_data(later, later_image, "(a) READ after the recovery");

    // Drop X with READs behind A: the last READ pushed is discarded
    note("(a) READ X dropped at a full FIFO, READ A started and READs behind it");
    refresh_entry(first, first_image);
    drop_at_full_fifo(first, 1'b1, "(a) READs behind A", edge_at);
    watch_from = cycle + 2;
    watch_engine(watch_from, CaptureWatch);
    void'(valid_span(edge_at, watch_from + 1, watch_from + CaptureWatch, 1'b0,
                     "(a) READs behind A discarded, A captured"));
    expect_status(32'h9, "(a) overflow with READs discarded");
    refresh_entry(later, later_image);
    read_own_data(later, later_image, "(a) READ after the recovery");

    // Flush READs by the clearing STATUS write before A's capture
    note("(c) READs behind A flushed by the clearing STATUS write");
    refresh_entry(first, first_image);
    drop_at_full_fifo(first, 1'b1, "(c) flush", edge_at);
    reg_read(RegFifoFree, value);
    check(value < CmdFifoDepth / 2,
          $sformatf("(c) FIFO_FREE %0d ahead of the clear, expected most READs still queued", value));
    note($sformatf("(c) %0d READs still queued ahead of the clear", CmdFifoDepth - value));
    clear_command_errors("(c) flush", value);
    check(value[StatusOverflow] && (value & ~32'h9) == 0,
          $sformatf("(c) STATUS 0x%02h ahead of the clear, expected overflow", value));
    expect_fifo_free(CmdFifoDepth, "(c) right after the clearing write");
    watch_from = cycle + 2;
    watch_engine(watch_from, CaptureWatch);
    void'(valid_span(edge_at, watch_from + 1, watch_from + CaptureWatch, 1'b0,
                     "(c) READs flushed, A captured"));
    expect_status(32'h0, "(c) flush ahead of the engine");
    refresh_entry(later, later_image);
    read_own_data(later, later_image, "(c) READ after the flush");

    // Flush, then push B at once: A's capture comes after B's push
    note("(c) READs flushed, READ B pushed before A's capture");
    refresh_entry(first, first_image);
    refresh_entry(second, second_image);
    drop_at_full_fifo(first, 1'b1, "(c) flush then B", edge_at);
    clear_command_errors("(c) flush then B", value);
    follow_read_steps(axi_push(RegCmd, read_word(second)), "(c) READ B behind the flush", data,
                      valid);
    if (valid && data == first_image)
      fail($sformatf("(c) READ B behind the flush returned A's image 0x%016h", data));
    else if (valid)
      check(data == second_image, $sformatf("(c) READ B returned 0x%016h, expected 0x%016h", data,
                                            second_image));
    expect_status(32'h0, "(c) flush then B");

    // An invalid command between A and B: B is discarded, A's capture follows the error
    note("(b) READ A, invalid command, READ B");
    refresh_entry(later, later_image);
    read_own_data(later, later_image, "(b) READ ahead of the part");
    refresh_entry(first, first_image);
    wait_engine_idle();
    edge_at = cycle + 4;
    void'(axi_push_at(edge_at, RegCmd, read_word(first)));
    void'(axi_push_at(edge_at + 1, RegCmd, raw_cmd_word(7, TableAction, 0)));
    void'(axi_push_at(edge_at + 2, RegCmd, read_word(second)));
    watch_engine(edge_at + 1, CaptureWatch);
    void'(valid_span(edge_at, edge_at + 2, edge_at + CaptureWatch, 1'b0, "(b) READ B discarded"));
    expect_status(32'hA, "(b) invalid command, then READ B");
    read_own_data(later, later_image, "(b) READ after the recovery");

    // An invalid command behind A alone: A is the last READ pushed and sets valid
    note("(b) READ A, then an invalid command");
    refresh_entry(first, first_image);
    wait_engine_idle();
    edge_at = cycle + 4;
    void'(axi_push_at(edge_at, RegCmd, read_word(first)));
    void'(axi_push_at(edge_at + 1, RegCmd, raw_cmd_word(7, TableAction, 0)));
    watch_engine(edge_at + 1, CaptureWatch);
    rise = first_valid(edge_at + 2, edge_at + CaptureWatch);
    check(rise != 0, "(b) READ A ahead of the error: read-back valid never set");
    if (rise != 0) begin
      void'(valid_span(edge_at, rise, edge_at + CaptureWatch, 1'b1,
                       "(b) READ A ahead of the error"));
      read_pair(data);
      check(data == first_image, $sformatf("(b) READBACK 0x%016h, expected A's 0x%016h", data,
                                           first_image));
    end
    expect_status(32'h2, "(b) READ A, then an invalid command");
    refresh_entry(later, later_image);
    read_own_data(later, later_image, "(b) READ after the recovery");

    // A READ out of range behind A is itself the last READ pushed, and it is discarded
    note("(b) READ A, then a READ out of range");
    refresh_entry(first, first_image);
    wait_engine_idle();
    edge_at = cycle + 4;
    void'(axi_push_at(edge_at, RegCmd, read_word(first)));
    void'(axi_push_at(edge_at + 1, RegCmd, cmd_word(OpRead, TableAction, RuleCount, 1'b0)));
    watch_engine(edge_at + 1, CaptureWatch);
    void'(valid_span(edge_at, edge_at + 2, edge_at + CaptureWatch, 1'b0,
                     "(b) READ out of range discarded"));
    expect_status(32'h4, "(b) READ out of range");
    read_own_data(later, later_image, "(b) READ after the recovery");

    // A READ pushed while an error is already set
    note("(b) READ pushed behind a standing command error");
    read_own_data(later, later_image, "(b) READ ahead of the error");
    wait_engine_idle();
    edge_at = cycle + 4;
    void'(axi_push_at(edge_at, RegCmd, raw_cmd_word(7, TableAction, 0)));
    void'(axi_push_at(edge_at + 20, RegCmd, read_word(second)));
    watch_engine(edge_at + 1, CaptureWatch);
    void'(valid_span(edge_at, edge_at + 2, edge_at + 21, 1'b1, "(b) invalid command, no READ"));
    void'(valid_span(edge_at, edge_at + 22, edge_at + CaptureWatch, 1'b0,
                     "(b) READ discarded behind the error"));
    expect_status(32'hA, "(b) standing error, then READ");
    refresh_entry(later, later_image);
    read_own_data(later, later_image, "(b) READ after the recovery");

    // Reset with READs started and queued
    foreach (reset_offsets[n]) begin
      int unsigned read_id;
      int unsigned engine_id;
      note($sformatf("(d) reset %0d cycles after the first of three READs", reset_offsets[n]));
      refresh_entry(first, first_image);
      wait_engine_idle();
      edge_at = cycle + 4;
      void'(axi_push_at(edge_at, RegCmd, read_word(first)));
      void'(axi_push_at(edge_at + 1, RegCmd, read_word(second)));
      void'(axi_push_at(edge_at + 2, RegCmd, read_word(later)));
      while (cycle < edge_at + reset_offsets[n]) @(posedge clk);
      apply_reset(4);
      sb_reset();
      @(posedge clk);

      // Read ENGINE and push a READ of the default mask in the first cycle after reset
      engine_id = axi_read_push(RegEngine);
      read_id = axi_push(RegCmd, read_word(mask));
      wait_read(engine_id, value, resp);
      check(value == 32'h8,
            $sformatf("(d) ENGINE 0x%08h in the first cycle after reset, expected 0x8", value));
      follow_read_steps(read_id, "(d) first READ after reset", data, valid);
      check(write_taken_cycle[read_id] == read_taken_at[engine_id],
            $sformatf("(d) READ taken in cycle %0d, ENGINE read in %0d", write_taken_cycle[read_id],
                      read_taken_at[engine_id]));
      if (valid)
        check(data == 64'hFFFF, $sformatf("(d) default mask 0x%016h after reset, expected 0xFFFF",
                                          data));
      refresh_entry(later, later_image);
      read_own_data(later, later_image, "(d) READ after reset");
    end

    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h at the end", value));
  endtask

  task automatic run_readback_test(string name);
    axi_exact = 1'b1;
    case (name)
      "readback_two_reads": test_readback_two_reads();
      "readback_counter_clears": test_readback_counter_clears();
      "readback_lost_reads": test_readback_lost_reads();
      default: fail($sformatf("unknown test %s", name));
    endcase
    note($sformatf("%0d cycle-exact window checks", axi_exact_checks));
  endtask
