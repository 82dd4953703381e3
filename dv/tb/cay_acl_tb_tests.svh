// Register and command tests

  task automatic test_reg_access();
    logic [31:0] value;
    logic [31:0] ahead;
    logic [1:0] resp;
    logic [11:0] unmapped[] = '{12'h028, 12'h02C, 12'h0FC, 12'h184, 12'h1FC, 12'h284, 12'h2FC,
                                12'h300, 12'h800, 12'hFFC};
    logic [11:0] read_only[] = '{RegId, RegVersion, RegBuild, RegEngine, RegFifoFree, RegLookups,
                                 RegBanks, RegReadbackBase, RegReadbackBase + 12'd128};
    cay_axi_write_t q[$];
    logic [31:0] read_value;
    logic [1:0] read_resp;
    bit moved;

    wait_ready();

    // Check identity and reset values
    note("identity and reset values");
    reg_read(RegId, value);
    check(value == IdValue, $sformatf("ID 0x%08h", value));
    reg_read(RegVersion, value);
    check(value == VersionValue, $sformatf("VERSION 0x%08h", value));
    reg_read(RegBuild, value);
    check(value == {29'd0, CountersEn, PortRangeEn, SrcTrieEn}, $sformatf("BUILD 0x%08h", value));
    reg_read(RegEngine, value);
    check(value == 32'h8, $sformatf("ENGINE 0x%08h after reset", value));
    reg_read(RegStatus, value);
    check(value == 0, $sformatf("STATUS 0x%08h after reset", value));
    reg_read(RegIrqEnable, value);
    check(value == 0, $sformatf("IRQ_ENABLE 0x%08h after reset", value));
    reg_read(RegFifoFree, value);
    check(value == 64, $sformatf("FIFO_FREE %0d after reset", value));
    reg_read(RegLookups, value);
    check(value == 0, $sformatf("LOOKUPS %0d after reset", value));
    reg_read(RegBanks, value);
    check(value == 0, $sformatf("BANKS %0d after reset", value));
    foreach (read_only[i]) begin
      if (read_only[i] >= RegReadbackBase) begin
        reg_read(read_only[i], value);
        check(value == 0, $sformatf("READBACK at 0x%03h is 0x%08h after reset", read_only[i], value));
      end
    end

    // Read the write-only registers as zero
    note("write-only registers");
    reg_read(RegCmd, value);
    check(value == 0, "CMD reads nonzero");
    reg_read(RegDataBase, value);
    check(value == 0, "DATA 0 reads nonzero");
    reg_read(RegDataBase + 12'd128, value);
    check(value == 0, "DATA 32 reads nonzero");

    // Access unmapped addresses
    note("unmapped addresses");
    foreach (unmapped[i]) begin
      axi_read(unmapped[i], value, resp);
      check(resp == RespSlverr && value == 0,
            $sformatf("read of unmapped 0x%03h: resp %0d data 0x%08h", unmapped[i], resp, value));
      axi_write(unmapped[i], 32'hFFFF_FFFF, resp);
      check(resp == RespSlverr, $sformatf("write to unmapped 0x%03h: resp %0d", unmapped[i], resp));
    end
    check_clean_state("after unmapped writes");

    // Write the read-only registers
    note("read-only registers");
    foreach (read_only[i]) begin
      reg_read(read_only[i], ahead);
      axi_write(read_only[i], 32'hA5A5_A5A5, resp);
      check(resp == RespSlverr, $sformatf("write to read-only 0x%03h: resp %0d", read_only[i], resp));
      reg_read(read_only[i], value);
      check(value == ahead, $sformatf("read-only 0x%03h changed from 0x%08h to 0x%08h",
                                       read_only[i], ahead, value));
    end
    check_clean_state("after read-only writes");

    // Fill IRQ_ENABLE, which holds five bits
    note("IRQ_ENABLE");
    reg_write(RegIrqEnable, 32'hFFFF_FFFF);
    reg_read(RegIrqEnable, value);
    check(value == 32'h1F, $sformatf("IRQ_ENABLE 0x%08h after writing all ones", value));
    reg_write(RegIrqEnable, 32'h0A);
    reg_read(RegIrqEnable, value);
    check(value == 32'h0A, $sformatf("IRQ_ENABLE 0x%08h after writing 0x0A", value));

    // Read and write one register in the same cycle
    note("read and write of IRQ_ENABLE in one cycle");
    reg_write(RegIrqEnable, 32'h03);
    write_beside_read(cycle + 4, RegIrqEnable, 32'h1C, RegIrqEnable, resp, read_value, read_resp);
    check(resp == RespOkay && read_resp == RespOkay, "read or write of IRQ_ENABLE not OKAY");
    check(read_value == 32'h03,
          $sformatf("read beside a write of IRQ_ENABLE returned 0x%08h, expected the old 0x03",
                    read_value));
    reg_read(RegIrqEnable, value);
    check(value == 32'h1C, $sformatf("IRQ_ENABLE 0x%08h after the write", value));
    reg_write(RegIrqEnable, 32'h0);

    // Clear STATUS bits and follow irq_o
    note("STATUS and irq_o");
    reg_write(RegCmd, raw_cmd_word(0, TableAction, 0));
    wait_engine_idle();
    read_status(value);
    check(value == 32'h2, $sformatf("STATUS 0x%02h after an invalid opcode", value));
    check(!irq, "irq_o high with IRQ_ENABLE zero");
    reg_write(RegIrqEnable, 32'h2);
    wait_cycles(2);
    check(irq, "irq_o low with the invalid bit set and enabled");
    reg_write(RegIrqEnable, 32'h1D);
    wait_cycles(2);
    check(!irq, "irq_o high with the invalid bit disabled");
    reg_write(RegIrqEnable, 32'h2);
    reg_write(RegStatus, 32'h1D);
    read_status(value);
    check(value == 32'h2, $sformatf("STATUS 0x%02h after clearing other bits", value));
    reg_write(RegStatus, 32'h2);
    read_status(value);
    check(value == 32'h0, $sformatf("STATUS 0x%02h after clearing the invalid bit", value));
    wait_cycles(2);
    check(!irq, "irq_o high after STATUS cleared");

    // Clear an epoch fault that keys set in every cycle
    note("STATUS clear against an epoch fault set in the same cycle");
    push_write(q, TableDstTrie, trie_index(1, 0), empty_node_image(2'b00), TrieImageBits);
    push_write(q, TableDstRoot, 0, root_child_image(8'h20), RootImageBits);
    run_update(q, no_writes, empty_set(0));
    begin
      cay_raw_rule r = any_rule(0);
      r.dst = make_prefix({8'h20, 120'd0}, 8);
      source_outside_percent = 0;
      send_keys(r, 400);
      source_outside_percent = 15;
    end
    wait_cycles(100);
    read_status(value);
    check(value == 32'h10, $sformatf("STATUS 0x%02h while keys fault", value));
    reg_write(RegIrqEnable, 32'h10);
    reg_write(RegStatus, 32'h10);
    read_status(value);
    check(value[StatusEpochFault], "epoch fault cleared although keys set it every cycle");
    check(irq, "irq_o low with the epoch fault bit set and enabled");
    wait_results();
    reg_write(RegStatus, 32'h10);
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h after the faults stopped and were cleared", value));
    wait_cycles(2);
    check(!irq, "irq_o high after the fault bit was cleared");

    // Read a table back and follow ENGINE read-back valid
    note("read-back valid across a READ");
    begin
      cay_axi_write_t rq[$];
      logic [63:0] action_image = 64'h0123_4567_89AB_CDEF;
      int unsigned waited = 0;
      push_write(rq, TableDefaultAction, 0, StagingBits'(action_image), 64);
      push_read(rq, TableDefaultAction, 0, 1'b0);
      stream(rq);
      reg_read(RegEngine, value);
      check(!value[4], $sformatf("ENGINE 0x%08h: read-back valid set before the READ ran", value));
      do begin
        reg_read(RegEngine, value);
        waited++;
      end while (!value[4] && waited < 200);
      check(value[4], "read-back valid never set after a READ");
      reg_read(RegReadbackBase, read_value);
      check(read_value == action_image[31:0], $sformatf("READBACK 0 0x%08h", read_value));
      reg_read(RegReadbackBase + 12'd4, read_value);
      check(read_value == action_image[63:32], $sformatf("READBACK 1 0x%08h", read_value));
      wait_engine_idle();
    end
  endtask

  task automatic test_first_keys();
    logic [31:0] value;
    reset_with_first_access();

    note("first keys after reset");
    source_rules.delete();
    source_on = 1'b1;
    sink_ready_percent = 80;
    wait_cycles(2000);
    stop_source();
    wait_results();
    check(sb_hits == 0, "a key hit a rule after reset");
    reg_read(RegStatus, value);
    check(value == 0, $sformatf("STATUS 0x%02h after the first keys", value));
    reg_read(RegLookups, value);
    check(value == 32'(keys_accepted), $sformatf("LOOKUPS %0d after %0d keys", value, keys_accepted));
    reg_read(RegBanks, value);
    check(value == 32'(keys_accepted * BankCount),
          $sformatf("BANKS %0d after %0d keys with the default mask", value, keys_accepted));
    note($sformatf("%0d keys after reset, all missed with the default action", keys_accepted));
  endtask

  task automatic test_cmd_errors();
    logic [31:0] value;
    logic [1:0] resp;
    logic [StagingBits-1:0] readback;
    cay_axi_write_t q[$];
    int unsigned slverr;
    int unsigned first_old;
    bit ok;
    bit moved;
    bit start_epoch;
    cay_table_e absent[$];

    wait_ready();

    // Push invalid opcodes and tables
    note("invalid opcodes and table codes");
    for (int unsigned op = 0; op < 8; op++) begin
      if (op >= 1 && op <= 3) continue;
      expect_command_error(raw_cmd_word(op, TableAction, 0), StatusInvalid,
                           $sformatf("opcode %0d", op));
    end
    for (int unsigned t = 15; t < 32; t += 4) begin
      expect_command_error(raw_cmd_word(OpWrite, t, 0), StatusInvalid, $sformatf("WRITE table %0d", t));
      expect_command_error(raw_cmd_word(OpRead, t, 0), StatusInvalid, $sformatf("READ table %0d", t));
    end
    expect_command_error(raw_cmd_word(OpRead, TableRule, 0), StatusInvalid, "READ of RULE");
    expect_command_error(raw_cmd_word(OpWrite, TableCounter, 0), StatusInvalid, "WRITE of COUNTER");
    expect_command_error(raw_cmd_word(OpWrite, TableAction, 0, 1), StatusInvalid,
                         "WRITE with clear");
    expect_command_error(raw_cmd_word(OpRead, TableAction, 0, 1), StatusInvalid,
                         "READ of ACTION with clear");

    // Read absent tables, and present ones that must work
    note("tables absent from this build");
    if (!SrcTrieEn) absent = '{TableSrcRoot, TableSrcTrie, TableSrcResult};
    if (!PortRangeEn) begin
      absent.push_back(TableSrcRange);
      absent.push_back(TableDstRange);
    end
    foreach (absent[i]) begin
      expect_command_error(cmd_word(OpRead, absent[i], 0, 1'b0), StatusInvalid,
                           $sformatf("READ of absent table %0d", absent[i]));
      expect_command_error(cmd_word(OpWrite, absent[i], 0, 1'b0), StatusInvalid,
                           $sformatf("WRITE of absent table %0d", absent[i]));
    end
    if (!CountersEn)
      expect_command_error(cmd_word(OpRead, TableCounter, 0, 1'b0), StatusInvalid,
                           "READ of absent COUNTER");
    for (int t = 0; t <= 14; t++) begin
      if (t == int'(TableRule)) continue;
      if (!SrcTrieEn && (t == 5 || t == 7 || t == 9)) continue;
      if (!PortRangeEn && (t == 2 || t == 3)) continue;
      if (!CountersEn && t == 14) continue;
      table_read(cay_table_e'(t), (t == 7 || t == 8) ? trie_index(15, 1023) : 0, 1, readback);
      expect_status(0, $sformatf("READ of present table %0d", t));
    end

    // Push indices out of range
    note("index out of range");
    begin
      int unsigned tables[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 7, 8, 8, 9, 10, 11, 12, 13, 14};
      int unsigned bad[$] = '{16, 1, 8, 8, 1, 1, 1, 5, 16'h4000 + 1024 + 3, 1023, 16'h8000 + 15 * 1024,
                              16384, 16384 + 7, 2048, 2048, 2048, 2048};
      int unsigned good[$] = '{15, 0, 7, 7, 0, 0, 0, 15 * 1024 + 1023, 1024, 15 * 1024, 1024 + 17,
                               16383, 16383, 2047, 2047, 2047, 2047};
      foreach (tables[i]) begin
        int unsigned t = tables[i];
        cay_opcode_e op = (t == 11) ? OpWrite : OpRead;
        if (!SrcTrieEn && (t == 5 || t == 7 || t == 9)) continue;
        if (!PortRangeEn && (t == 2 || t == 3)) continue;
        if (!CountersEn && t == 14) continue;
        expect_command_error(cmd_word(op, cay_table_e'(t), bad[i], 1'b0), StatusRange,
                             $sformatf("table %0d index %0d", t, bad[i]));
        if (op == OpRead) begin
          table_read(cay_table_e'(t), good[i], 1, readback);
          expect_status(0, $sformatf("table %0d last index %0d", t, good[i]));
        end
      end
    end

    // Zero the actions that the overflow check reads
    note("FIFO overflow");
    q.delete();
    for (int unsigned i = 0; i < 100; i++) push_write(q, TableAction, 1000 + i, '0, ActionImageBits);
    stream(q);
    wait_engine_idle();
    q.delete();
    push_write(q, TableAction, 1000, StagingBits'(64'h0BAD_F00D_0000_0001), ActionImageBits);
    for (int unsigned i = 1; i < 100; i++) push_raw_cmd(q, cmd_word(OpWrite, TableAction, 1000 + i, 1'b0));
    slverr = write_slverr_count;
    stream_blind(q);
    wait_writes_idle();
    slverr = write_slverr_count - slverr;
    check(slverr > 0, "100 WRITE commands pushed in 102 cycles raised no overflow");
    read_status(value);
    check(value[StatusOverflow], $sformatf("STATUS 0x%02h after a FIFO overflow", value));
    note($sformatf("%0d writes dropped with SLVERR, STATUS 0x%02h", slverr, value));

    // Clear and expect the FIFO empty at once
    reg_write(RegStatus, value);
    reg_read(RegFifoFree, value);
    check(value == CmdFifoDepth, $sformatf("FIFO_FREE %0d right after clearing", value));
    wait_engine_idle(2000);
    read_status(value);
    if (value != 0) reg_write(RegStatus, value);

    // Check that the executed writes form a prefix of the pushed ones
    first_old = 100;
    for (int unsigned i = 0; i < 100; i++) begin
      table_read(TableAction, 1000 + i, 2, readback);
      if (readback[63:0] == 64'h0BAD_F00D_0000_0001) begin
        if (first_old < 100) fail($sformatf("action %0d written after action %0d was not", 1000 + i,
                                            1000 + first_old));
      end else begin
        check(readback[63:0] == 0, $sformatf("action %0d holds 0x%016h", 1000 + i, readback[63:0]));
        if (first_old == 100) first_old = i;
      end
    end
    note($sformatf("%0d of 100 WRITE commands ran before the halt and flush", first_old));
    check(first_old < 100 - slverr, "more writes ran than were accepted");

    // Check the staging buffer cleared with the error
    note("staging buffer cleared on clearing");
    q.delete();
    push_write(q, TableAction, 1200, StagingBits'(64'h1111_2222_3333_4444), ActionImageBits);
    push_raw_cmd(q, raw_cmd_word(7, 0, 0));
    stream(q);
    expect_status(32'h2, "invalid opcode behind an action write");
    reg_write(RegCmd, cmd_word(OpWrite, TableAction, 1201, 1'b0));
    wait_engine_idle();
    table_read(TableAction, 1200, 2, readback);
    check(readback[63:0] == 64'h1111_2222_3333_4444, "action written before the error lost");
    table_read(TableAction, 1201, 2, readback);
    check(readback[63:0] == 0, $sformatf("staging kept 0x%016h after the clear", readback[63:0]));

    // Halt behind an error, FLIP included
    note("halt behind an error");
    q.delete();
    push_write(q, TableAction, 1300, '0, ActionImageBits);
    push_write(q, TableAction, 1301, '0, ActionImageBits);
    stream(q);
    reg_read(RegEngine, value);
    start_epoch = value[EngineEpoch];
    q.delete();
    push_write(q, TableDefaultAction, 0, StagingBits'(64'hDEFA_0000_0000_0001), ActionImageBits);
    push_raw_cmd(q, raw_cmd_word(OpWrite, 31, 0));
    push_write(q, TableAction, 1300, StagingBits'(64'h5555), ActionImageBits);
    push_write(q, TableDefaultMask, 0, StagingBits'(16'h0001), 16);
    push_flip(q);
    push_write(q, TableAction, 1301, StagingBits'(64'h6666), ActionImageBits);
    sb_prepare_flip(empty_set(64'hDEFA_0000_0000_0001));
    stream(q);
    wait_engine_idle();
    read_status(value);
    check(value == 32'hA, $sformatf("STATUS 0x%02h after an invalid table and more commands", value));
    reg_read(RegEngine, value);
    check(value[EngineEpoch] == start_epoch, "a FLIP behind a command error ran");
    sb_flip_cancelled_now();
    reg_write(RegStatus, 32'hA);
    table_read(TableAction, 1300, 2, readback);
    check(readback[63:0] == 0, "action written behind a command error");
    table_read(TableAction, 1301, 2, readback);
    check(readback[63:0] == 0, "action written behind a discarded FLIP");
    table_read(TableDefaultMask, 0, 1, readback);
    check(readback[15:0] == 16'hFFFF, $sformatf("default mask 0x%04h written behind an error",
                                                readback[15:0]));
    send_keys(any_rule(0), 20);
    wait_results();

    // Recover from an error before the FLIP by resending the whole update
    note("recovery, error before the FLIP");
    begin
      cay_rule_set next = empty_set(64'hA1A1);
      cay_axi_write_t update[$];
      next.rules[10] = vrf_rule(5, 64'hB1B1);
      push_write(update, TableDefaultAction, 0, StagingBits'(64'hA1A1), ActionImageBits);
      push_write(update, TableAction, 10, StagingBits'(64'hB1B1), ActionImageBits);
      push_write(update, TableRule, 10, rule_image(next.rules[10], 1'b1), RuleImageBits);
      q = update;
      q.insert(3, '{addr: RegCmd, data: raw_cmd_word(OpRead, TableRule, 0)});
      push_flip(q);
      sb_prepare_flip(next);
      stream(q);
      wait_engine_idle();
      reg_read(RegEngine, value);
      read_status(value);
      check(value == 32'hA, $sformatf("STATUS 0x%02h after READ of RULE mid-update", value));
      reg_read(RegEngine, value);
      if (value[EngineEpoch] == start_epoch) begin
        sb_flip_cancelled_now();
        reg_write(RegStatus, 32'hA);
        run_update(update, no_writes, next);
      end else fail("FLIP ran behind a command error");
      send_keys(next.rules[10], 30);
      send_keys(any_rule(0), 30);
      wait_results();
      check(rule_hits[10] >= 15, $sformatf("rule 10 hit by %0d of 30 keys after the recovery",
                                           rule_hits[10]));
    end

    // Recover from an error behind the FLIP by resending the retire writes
    note("recovery, error behind the FLIP");
    begin
      cay_axi_write_t retire[$];
      cay_rule_set next = sb_set[sb_epoch].clone();
      reg_read(RegEngine, value);
      start_epoch = value[EngineEpoch];
      next.default_action = 64'hA2A2;
      push_write(retire, TableDstResult, 100,
                 result_image(2'b11, label_of(20'h12345, 20), label_of(20'h12345, 20)),
                 ResultImageBits);
      q.delete();
      push_write(q, TableDefaultAction, 0, StagingBits'(64'hA2A2), ActionImageBits);
      push_flip(q);
      push_raw_cmd(q, raw_cmd_word(OpWrite, TableDefaultMask, 1));
      q = {q, retire};
      sb_prepare_flip(next);
      stream(q);
      wait_flip(moved);
      wait_engine_idle();
      read_status(value);
      check(value == 32'hC, $sformatf("STATUS 0x%02h after a range error behind the FLIP", value));
      reg_read(RegEngine, value);
      check(value[EngineEpoch] != start_epoch, "FLIP ahead of the error did not run");
      reg_write(RegStatus, 32'hC);
      stream(retire);
      wait_engine_idle();
      table_read(TableDstResult, 100, 2, readback);
      check(readback[51:0] == result_image(2'b11, label_of(20'h12345, 20), label_of(20'h12345, 20)),
            $sformatf("result entry 0x%013h after resending the retire writes", readback[51:0]));
      send_keys(any_rule(0), 20);
      wait_results();
    end
  endtask
