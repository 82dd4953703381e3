// AXI4-Lite timing and backpressure tests

  typedef struct {
    int unsigned skew;
    int unsigned bready_low;
    int unsigned rready_low;
  } axi_knobs_t;

  function automatic axi_knobs_t axi_knobs_off();
    axi_knobs_t saved;
    saved.skew = axi_skew_percent;
    saved.bready_low = axi_bready_low_percent;
    saved.rready_low = axi_rready_low_percent;
    axi_skew_percent = 0;
    axi_bready_low_percent = 0;
    axi_rready_low_percent = 0;
    return saved;
  endfunction

  function automatic void axi_knobs_restore(axi_knobs_t saved);
    axi_skew_percent = saved.skew;
    axi_bready_low_percent = saved.bready_low;
    axi_rready_low_percent = saved.rready_low;
  endfunction

  // Reset the block between parts of a test and forget its tables
  task automatic axi_reset();
    note("reset between parts");
    stop_source();
    wait_results();
    wait_writes_idle();
    wait_reads_idle();
    apply_reset();
    sb_reset();
    host = new(SrcTrieEn, PortRangeEn, CountersEn);
    wait_ready();
  endtask

  // Responses held low while further requests wait behind them
  task automatic axi_held_responses();
    logic [31:0] value;
    int unsigned first_id;
    int unsigned sent_before;
    longint unsigned read_end;
    longint unsigned writes_end;

    // Hold B across six queued writes: two answered, two held in the buffers, two refused
    note("BREADY held low across six queued writes");
    wait_writes_idle();
    wait_reads_idle();
    @(posedge clk);
    hold_bready(150);
    first_id = write_next_id;
    sent_before = write_sent;
    for (int unsigned i = 0; i < 6; i++) void'(axi_push(RegIrqEnable, 32'(i + 1)));
    wait_cycles(60);
    check(write_sent - sent_before == 4,
          $sformatf("%0d writes accepted while BREADY was low, expected 4", write_sent - sent_before));
    check(write_done == first_id, "a write response taken while BREADY was low");
    reg_read(RegIrqEnable, value);
    check(value == 32'h2, $sformatf("IRQ_ENABLE 0x%02h read while two responses waited, expected 0x02",
                                    value));
    wait_writes_idle();
    for (int unsigned i = 0; i < 6; i++)
      check(write_resp[first_id+i] == RespOkay,
            $sformatf("queued write %0d answered %0d", i, write_resp[first_id+i]));
    reg_read(RegIrqEnable, value);
    check(value == 32'h6, $sformatf("IRQ_ENABLE 0x%02h after the queued writes", value));

    // Hold R while writes go on
    note("RREADY held low while writes go on");
    hold_rready(150);
    fork
      begin
        reg_read(RegIrqEnable, value);
        read_end = cycle;
      end
      begin
        wait_cycles(3);
        for (int unsigned i = 0; i < 3; i++) void'(axi_push(RegIrqEnable, 32'h10 | 32'(i)));
        wait_writes_idle();
        writes_end = cycle;
      end
    join
    check(value == 32'h6, $sformatf("held read of IRQ_ENABLE returned 0x%02h, expected 0x06", value));
    check(writes_end < read_end, $sformatf("writes ended in cycle %0d, behind the held read in %0d",
                                           writes_end, read_end));
    reg_read(RegIrqEnable, value);
    check(value == 32'h12, $sformatf("IRQ_ENABLE 0x%02h after writes beside a held read", value));

    // Hold both with a write and a read outstanding
    note("BREADY and RREADY held low together");
    hold_bready(100);
    hold_rready(100);
    fork
      reg_write(RegIrqEnable, 32'h0);
      reg_read(RegId, value);
    join
    check(value == IdValue, $sformatf("ID 0x%08h read beside a held write response", value));
    reg_read(RegIrqEnable, value);
    check(value == 32'h0, $sformatf("IRQ_ENABLE 0x%02h after the held write", value));
  endtask

  // A short classification with one update under traffic
  task automatic axi_short_classify();
    cay_prefix_t src_pool[$];
    cay_prefix_t dst_pool[$];
    cay_rule_set first;
    cay_rule_set second;
    bit ok;

    note("classification with an update through the stalled window");
    prefix_pool(src_pool, 2, 6);
    prefix_pool(dst_pool, 2, 6);
    first = random_set(24, src_pool, dst_pool);
    load_set(first, ok);
    if (!ok) return;
    second = mutate_set(first, 6, 6, src_pool, dst_pool);
    source_from(first);
    source_from(second, 1'b1);
    source_on = 1'b1;
    sink_ready_percent = 80;
    wait_cycles(2000);
    update_under_traffic(second, ok);
    wait_cycles(2000);
    stop_source();
    wait_results();
    check(sb_hits > 0, "no key hit a rule");
  endtask

  task automatic test_axi_backpressure();
    if (axi_skew_percent == 0 && axi_bready_low_percent == 0 && axi_rready_low_percent == 0) begin
      axi_skew_percent = 60;
      axi_gap_max = 5;
      axi_ar_gap_percent = 30;
      axi_bready_low_percent = 20;
      axi_rready_low_percent = 20;
      axi_stall_max = 10;
    end
    note($sformatf({"AXI skew %0d%% (gaps up to %0d), AR gaps %0d%%, BREADY low %0d%%, ",
                    "RREADY low %0d%%, stalls up to %0d"}, axi_skew_percent, axi_gap_max,
                   axi_ar_gap_percent, axi_bready_low_percent, axi_rready_low_percent,
                   axi_stall_max + 1));

    test_reg_access();
    axi_reset();
    test_cmd_errors();
    axi_held_responses();
    axi_reset();
    axi_short_classify();

    note($sformatf("writes with AW first %0d, W first %0d, both delayed %0d", axi_writes_aw_first,
                   axi_writes_w_first, axi_writes_delayed));
    note($sformatf("B held %0d cycles (longest %0d), R held %0d cycles (longest %0d)",
                   axi_b_held_cycles, axi_b_held_max, axi_r_held_cycles, axi_r_held_max));
    note($sformatf("%0d cycles with a write waiting behind a held response", axi_w_blocked_by_b));
    note($sformatf("AW taken up to %0d ahead of its W, W up to %0d ahead of its AW",
                   axi_aw_ahead_max, axi_w_ahead_max));
    check(axi_writes_aw_first > 0 && axi_writes_w_first > 0 && axi_writes_delayed > 0,
          "some write order never drawn");
    check(axi_aw_ahead_max > 0 && axi_w_ahead_max > 0, "AW and W were never taken apart");
    check(axi_b_held_max > 1 && axi_r_held_max > 1, "no response held for more than a cycle");
    check(axi_w_blocked_by_b > 0, "no write waited behind a held response");
  endtask

  // READ commands pushed at every offset from the capture of an earlier READ
  task automatic test_axi_readback_meet();
    axi_knobs_t saved;
    logic [63:0] action = 64'h5EED_0001_2345_6789;
    logic [31:0] read_word = cmd_word(OpRead, TableDefaultAction, 0, 1'b0);
    logic [31:0] engine;
    logic [31:0] value;
    logic [1:0] resp;
    logic [1:0] read_resp;
    int unsigned id;
    int unsigned regime;
    int unsigned last_regime = 0;
    int unsigned meets = 0;
    int unsigned meet_offset = 0;
    int unsigned seen[3] = '{0, 0, 0};
    int unsigned capture_delay;
    longint unsigned edge_at;
    bit valid_beside;
    bit valid_later;

    saved = axi_knobs_off();
    wait_ready();
    table_write(TableDefaultAction, 0, StagingBits'(action), ActionImageBits);
    wait_engine_idle();

    // Time one READ's capture by polling ENGINE
    edge_at = cycle + 3;
    write_at(edge_at, RegCmd, read_word, id);
    do reg_read(RegEngine, engine);
    while (!engine[EngineReadback] && cycle - edge_at < 1000);
    check(engine[EngineReadback], "read-back valid never set after a READ");
    capture_delay = int'(read_taken_cycle - edge_at);
    note($sformatf("read-back valid seen %0d cycles after the READ was written", capture_delay));

    note($sformatf("second READ pushed 1 to %0d cycles after the first", capture_delay + 8));
    for (int unsigned offset = 1; offset <= capture_delay + 8; offset++) begin
      wait_engine_idle();
      wait_reads_idle();

      // Push the first READ, then the second beside a read of ENGINE
      edge_at = cycle + 3;
      id = axi_push_at(edge_at, RegCmd, read_word);
      write_beside_read(edge_at + offset, RegCmd, read_word, RegEngine, resp, engine, read_resp);
      check(write_taken_cycle[id] == edge_at,
            $sformatf("offset %0d: first READ taken in cycle %0d, meant for %0d", offset,
                      write_taken_cycle[id], edge_at));
      check(resp == RespOkay && read_resp == RespOkay,
            $sformatf("offset %0d: READ push answered %0d, ENGINE read %0d", offset, resp, read_resp));
      valid_beside = engine[EngineReadback];

      // Read ENGINE once the first capture is certain and the second is not yet due
      while (cycle < edge_at + capture_delay) @(posedge clk);
      reg_read(RegEngine, engine);
      valid_later = engine[EngineReadback];

      // Sort the outcome: capture behind the push, in its cycle, or ahead of it
      if (valid_beside && valid_later) begin
        fail($sformatf("offset %0d: read-back valid still set after a READ was pushed", offset));
        continue;
      end
      regime = valid_beside ? 2 : (valid_later ? 0 : 1);
      seen[regime]++;
      if (regime == 1) begin
        meets++;
        meet_offset = offset;
      end
      if (regime < last_regime)
        fail($sformatf("offset %0d: outcome %0d after outcome %0d at a shorter offset", offset,
                       regime, last_regime));
      last_regime = regime;

      // Let the second READ finish and check its data
      wait_engine_idle();
      reg_read(RegEngine, engine);
      check(engine[EngineReadback], $sformatf("offset %0d: read-back valid clear after both READs",
                                              offset));
      if (offset % 16 == 0) begin
        reg_read(RegReadbackBase, value);
        check(value == action[31:0], $sformatf("offset %0d: READBACK 0 0x%08h", offset, value));
        reg_read(RegReadbackBase + 12'd4, value);
        check(value == action[63:32], $sformatf("offset %0d: READBACK 1 0x%08h", offset, value));
      end
    end
    note($sformatf("offsets with the capture after the push %0d, in its cycle %0d, before it %0d",
                   seen[0], seen[1], seen[2]));
    check(seen[0] > 0 && seen[2] > 0, "the sweep did not cross the first READ's capture");
    check(meets == 1, $sformatf("%0d offsets pushed the READ in the capture cycle, expected one",
                                meets));
    if (meets == 1)
      note($sformatf("READ pushed %0d cycles after its predecessor met the capture, read-back valid clear",
                     meet_offset));
    axi_knobs_restore(saved);
  endtask

  // A command written in every cycle around the first pop from a full FIFO
  task automatic test_axi_fifo_full_pop();
    int unsigned max_offset = 60;
    int unsigned action_base = 1600;
    axi_knobs_t saved;
    cay_axi_write_t q[$];
    logic [StagingBits-1:0] readback;
    logic [31:0] value;
    logic [31:0] free;
    logic [31:0] status;
    logic [1:0] resp;
    logic [1:0] read_resp;
    logic [63:0] pattern;
    longint unsigned release_edge;
    int unsigned errors_before;
    int unsigned last_full = 0;
    int unsigned first_free = 0;
    bit moved;

    saved = axi_knobs_off();
    wait_ready();

    // Zero the actions the trials write
    for (int unsigned i = 0; i <= max_offset; i++)
      push_write(q, TableAction, action_base + i, '0, ActionImageBits);
    stream(q);
    wait_engine_idle();

    note($sformatf("CMD write 1 to %0d cycles after the sink resumes under a full FIFO", max_offset));
    for (int unsigned offset = 1; offset <= max_offset; offset++) begin
      pattern = {32'h0F0F_0000 | 32'(offset), 32'hF0F0_0000 | 32'(offset)};

      // Park old-epoch results behind a stalled sink
      sink_ready_percent = 100;
      sink_stall = 1'b1;
      send_keys(any_rule(0), 16);
      while (key_script.size() > 0 || key_valid) @(posedge clk);
      wait_cycles(Latency + 8);

      // Hold a FLIP in its drain and fill the FIFO behind it
      reg_write(RegCmd, cmd_word(OpFlip, TableClass, 0, 1'b0));
      wait_flip(moved);
      reg_read(RegEngine, value);
      check(value[EngineDrain], $sformatf("offset %0d: ENGINE 0x%02h, no drain pending", offset, value));
      q.delete();
      for (int unsigned i = 0; i < CmdFifoDepth; i++) begin
        cay_axi_write_t w;
        w.addr = RegDataBase + 12'(4 * (i % 2));
        w.data = pattern[32*(i%2)+:32];
        q.push_back(w);
      end
      errors_before = write_slverr_count;
      stream_blind(q);
      wait_writes_idle();
      check(write_slverr_count == errors_before, $sformatf("offset %0d: FIFO fill answered SLVERR",
                                                           offset));
      reg_read(RegFifoFree, free);
      check(free == 0, $sformatf("offset %0d: FIFO_FREE %0d after 64 pushes under a drain", offset,
                                 free));

      // Release the sink at a known edge and push a WRITE beside a read of FIFO_FREE
      @(negedge clk);
      sink_stall = 1'b0;
      release_edge = cycle;
      write_beside_read(release_edge + offset, RegCmd,
                        cmd_word(OpWrite, TableAction, action_base + offset, 1'b0), RegFifoFree, resp,
                        free, read_resp);
      check(read_resp == RespOkay, $sformatf("offset %0d: FIFO_FREE read answered %0d", offset,
                                             read_resp));
      wait_results();
      wait_engine_idle();
      read_status(status);
      if (status != 0) reg_write(RegStatus, status);
      table_read(TableAction, action_base + offset, 2, readback);

      // Check the write against the FIFO_FREE value of its own cycle
      if (free == 0) begin
        last_full = offset;
        check(resp == RespSlverr, $sformatf("offset %0d: WRITE answered %0d with FIFO_FREE zero",
                                            offset, resp));
        check(status[StatusOverflow], $sformatf("offset %0d: STATUS 0x%02h, no overflow", offset,
                                                status));
        check(readback[63:0] == 0, $sformatf("offset %0d: dropped WRITE wrote 0x%016h", offset,
                                             readback[63:0]));
      end else begin
        if (first_free == 0) first_free = offset;
        check(resp == RespOkay, $sformatf("offset %0d: WRITE answered %0d with FIFO_FREE %0d", offset,
                                          resp, free));
        check(status == 0, $sformatf("offset %0d: STATUS 0x%02h after an accepted WRITE", offset,
                                     status));
        check(readback[63:0] == pattern, $sformatf("offset %0d: action 0x%016h, expected 0x%016h",
                                                   offset, readback[63:0], pattern));
      end
      if (free == 0 && first_free != 0)
        fail($sformatf("offset %0d: FIFO_FREE zero again after it read %0d", offset, free));
      read_status(status);
      check(status == 0, $sformatf("offset %0d: STATUS 0x%02h after clearing", offset, status));
    end
    note($sformatf("FIFO_FREE read zero up to offset %0d and nonzero from offset %0d", last_full,
                   first_free));
    check(last_full > 0 && first_free == last_full + 1,
          "the sweep did not cross the first pop from the full FIFO");
    axi_knobs_restore(saved);
  endtask

  // Every AXI test checks the window against the buffers of the specification
  task automatic run_axi_test(string name);
    axi_exact = 1'b1;
    case (name)
      "axi_backpressure": test_axi_backpressure();
      "axi_readback_meet": test_axi_readback_meet();
      "axi_fifo_full_pop": test_axi_fifo_full_pop();
      default: run_axi_review_test(name);
    endcase
    note($sformatf("%0d cycle-exact window checks", axi_exact_checks));
  endtask
