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
    int unsigned watch = 2 * SlotHoldCycles + 60;
    int unsigned first_id;
    int unsigned second_id;
    int unsigned capture_delay;
    int unsigned meet_offset;
    int unsigned meets = 0;
    int unsigned meet_seen = 0;
    int unsigned regime;
    int unsigned seen[3] = '{0, 0, 0};
    longint unsigned edge_at;
    longint unsigned capture;
    longint unsigned push;
    longint unsigned rise;
    bit valid_beside;
    bit last_beside = 1'b0;
    string what;

    saved = axi_knobs_off();
    wait_ready();
    table_write(TableDefaultAction, 0, StagingBits'(action), ActionImageBits);
    wait_engine_idle();

    // Time a lone READ's capture with ENGINE read in every cycle
    edge_at = cycle + 4;
    first_id = axi_push_at(edge_at, RegCmd, read_word);
    watch_engine(edge_at + 1, watch);
    rise = first_valid(edge_at + 2, edge_at + watch);
    check(rise != 0, "read-back valid never set after a lone READ");
    if (rise == 0) begin
      axi_knobs_restore(saved);
      return;
    end
    capture_delay = int'(rise - 1 - edge_at);
    meet_offset = capture_delay - 1;
    note($sformatf({"lone READ accepted in cycle c is captured in cycle c+%0d, so a READ ",
                    "accepted %0d cycles behind it meets the capture"}, capture_delay, meet_offset));

    note($sformatf("second READ pushed 1 to %0d cycles after the first", capture_delay + 8));
    for (int unsigned offset = 1; offset <= capture_delay + 8; offset++) begin
      wait_engine_idle();
      wait_reads_idle();
      what = $sformatf("offset %0d", offset);

      // Push both READs and read ENGINE in every cycle, also beside the second push
      edge_at = cycle + 4;
      first_id = axi_push_at(edge_at, RegCmd, read_word);
      second_id = axi_push_at(edge_at + offset, RegCmd, read_word);
      watch_engine(edge_at + 1, offset + watch);
      wait_write(second_id, resp);
      check(write_taken_cycle[first_id] == edge_at
            && write_taken_cycle[second_id] == edge_at + offset,
            $sformatf("%s: READs taken in cycles %0d and %0d, meant for %0d and %0d", what,
                      write_taken_cycle[first_id], write_taken_cycle[second_id], edge_at,
                      edge_at + offset));
      check(resp == RespOkay, $sformatf("%s: second READ answered %0d", what, resp));
      capture = edge_at + capture_delay;
      push = edge_at + offset + 1;
      valid_beside = engine_valid_at[push];

      // Sort by the lone timing: pushed before the capture, in its cycle, or after it
      regime = push < capture ? 0 : (push == capture ? 1 : 2);
      seen[regime]++;
      if (valid_beside && !last_beside) begin
        meets++;
        meet_seen = offset - 1;
      end else if (!valid_beside && last_beside)
        fail($sformatf("%s: read-back valid clear beside the push, set at a shorter offset", what));
      last_beside = valid_beside;

      // Only the first capture ahead of the push may set read-back valid
      if (regime == 2) begin
        void'(valid_span(edge_at, edge_at + 2, capture, 1'b0, what));
        void'(valid_span(edge_at, capture + 1, push, 1'b1, what));
      end else void'(valid_span(edge_at, edge_at + 2, push, 1'b0, what));

      // Keep read-back valid clear from the push to the second READ's own capture
      rise = first_valid(push + 1, edge_at + offset + watch);
      if (rise == 0) begin
        fail($sformatf("%s: read-back valid never set for the second READ", what));
        continue;
      end
      if (regime < 2)
        check(rise - 1 >= capture + SlotHoldCycles,
              $sformatf({"%s: read-back valid set in cycle c+%0d, before the second READ could ",
                         "be captured (the first capture is in c+%0d, the engine holds a slot ",
                         "%0d cycles)"},
                        what, rise - 1 - edge_at, capture_delay, SlotHoldCycles));
      void'(valid_span(edge_at, rise, edge_at + offset + watch, 1'b1, what));

      // Let the second READ finish and check its data
      wait_engine_idle();
      reg_read(RegEngine, engine);
      check(engine[EngineReadback], $sformatf("%s: read-back valid clear after both READs", what));
      if (offset % 16 == 0) begin
        reg_read(RegReadbackBase, value);
        check(value == action[31:0], $sformatf("%s: READBACK 0 0x%08h", what, value));
        reg_read(RegReadbackBase + 12'd4, value);
        check(value == action[63:32], $sformatf("%s: READBACK 1 0x%08h", what, value));
      end
    end
    note($sformatf("offsets with the push before the capture %0d, in its cycle %0d, after it %0d",
                   seen[0], seen[1], seen[2]));
    check(seen[0] > 0 && seen[2] > 0, "the sweep did not cross the first READ's capture");
    check(meets == 1,
          $sformatf("read-back valid beside the push turned from clear to set at %0d offsets, expected one",
                    meets));
    check(seen[1] == 1 && meet_seen == meet_offset,
          $sformatf({"the last push beside a clear read-back valid was at offset %0d, the lone ",
                     "capture gives %0d"}, meet_seen, meet_offset));
    if (meets == 1)
      note($sformatf("READ pushed %0d cycles after its predecessor met the capture, read-back valid clear",
                     meet_seen));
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
