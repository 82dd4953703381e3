// AXI4-Lite window corner cases

  localparam int unsigned ReviewAction = 1800;

  // Read FIFO_FREE and compare it with an exact count
  task automatic expect_fifo_free(int unsigned expected, string what);
    logic [31:0] value;
    reg_read(RegFifoFree, value);
    check(value == expected, $sformatf("%s: FIFO_FREE %0d, expected %0d", what, value, expected));
  endtask

  // Push writes one per cycle and check that every one is answered OKAY
  task automatic push_all_okay(cay_axi_write_t q[$], string what);
    int unsigned errors_before = write_slverr_count;
    stream_blind(q);
    wait_writes_idle();
    check(write_slverr_count == errors_before,
          $sformatf("%s: %0d of %0d writes answered SLVERR", what,
                    write_slverr_count - errors_before, q.size()));
  endtask

  // Push a READ and poll ENGINE until read-back valid is set
  task automatic read_until_valid(cay_table_e table_id, int unsigned index, string what);
    logic [31:0] engine;
    longint unsigned start;
    reg_write(RegCmd, cmd_word(OpRead, table_id, index, 1'b0));
    start = cycle;
    do reg_read(RegEngine, engine);
    while (!engine[EngineReadback] && cycle - start < 5000);
    check(engine[EngineReadback], $sformatf("%s: read-back valid never set", what));
  endtask

  task automatic read_pair(output logic [63:0] pair);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(RegReadbackBase, low);
    reg_read(RegReadbackBase + 12'd4, high);
    pair = {high, low};
  endtask

  // Collect the answers of a READBACK 0 and READBACK 1 read
  task automatic wait_pair(int unsigned low_id, int unsigned high_id, output logic [63:0] pair);
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] low_resp;
    logic [1:0] high_resp;
    wait_read(low_id, low, low_resp);
    wait_read(high_id, high, high_resp);
    check(low_resp == RespOkay && high_resp == RespOkay,
          $sformatf("READBACK reads answered %0d and %0d", low_resp, high_resp));
    pair = {high, low};
  endtask

  // Send keys under one destination /8
  task automatic send_dst_keys(bit [7:0] first_byte, int unsigned count);
    cay_raw_rule r = any_rule(0);
    r.dst = make_prefix({first_byte, 120'd0}, 8);
    source_outside_percent = 0;
    send_keys(r, count);
    source_outside_percent = 15;
    wait_results();
  endtask

  // STATUS written with all ones while an update sits in the FIFO
  task automatic test_axi_status_no_flush();
    cay_axi_write_t q[$];
    cay_axi_write_t head[$];
    cay_axi_write_t tail[$];
    logic [StagingBits-1:0] word;
    logic [StagingBits-1:0] readback;
    logic [31:0] value;
    logic [1:0] resp;
    int unsigned index = trie_index(3, 7);
    int unsigned marker_index = ReviewAction;
    int unsigned kept_index = ReviewAction + 1;
    logic [63:0] marker = 64'h4D41_524B_0000_0001;
    logic [63:0] kept = 64'h4B45_5054_0000_0002;

    set_knobs(0, 0, 0, 0, 1);
    wait_ready();

    // Raise an epoch fault through an invalid stage-1 node, then empty the root again
    note("epoch fault from keys under a node not valid in their epoch");
    push_write(q, TableDstTrie, trie_index(1, 0), empty_node_image(2'b00), TrieImageBits);
    push_write(q, TableDstRoot, 0, root_child_image(8'h20), RootImageBits);
    run_update(q, no_writes, empty_set(0));
    send_dst_keys(8'h20, 8);
    q.delete();
    push_write(q, TableDstRoot, 0, '0, RootImageBits);
    run_update(q, no_writes, empty_set(0));
    read_status(value);
    check(value == 32'h10, $sformatf("STATUS 0x%02h after the faulting keys, expected 0x10",
                                     value));

    // Mark the actions that the flush cases write
    q.delete();
    push_write(q, TableAction, marker_index, StagingBits'(marker), ActionImageBits);
    push_write(q, TableAction, kept_index, StagingBits'(kept), ActionImageBits);
    stream(q);
    wait_engine_idle();

    // Split a trie word write around the STATUS write
    for (int unsigned k = 0; k < StagingWords; k++) word[32*k+:32] = $urandom();
    word[0] = 1'b1;
    word = word & {{(StagingBits - TrieImageBits) {1'b0}}, {TrieImageBits{1'b1}}};
    q.delete();
    push_write(q, TableDstTrie, index, word, TrieImageBits);
    for (int unsigned i = 0; i < q.size(); i++) begin
      if (i < 9) head.push_back(q[i]);
      else tail.push_back(q[i]);
    end

    note("STATUS 0x1F between DATA 8 and DATA 9 of a trie word write, no command error set");
    freeze_engine();
    expect_fifo_free(CmdFifoDepth, "frozen engine");
    push_all_okay(head, "DATA 0 to 8");
    expect_fifo_free(CmdFifoDepth - 9, "DATA 0 to 8 queued");
    reg_write(RegStatus, 32'h1F);
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h after writing 0x1F, expected 0", value));
    expect_fifo_free(CmdFifoDepth - 9, "after STATUS 0x1F");
    reg_read(RegEngine, value);
    check(value[EngineBusy], $sformatf("ENGINE 0x%02h, busy clear with DATA queued", value));
    push_all_okay(tail, "DATA 9 to 31 and WRITE");
    expect_fifo_free(CmdFifoDepth - 33, "whole write queued");
    thaw_engine();
    reg_read(RegEngine, value);
    check(!value[EngineBusy], $sformatf("ENGINE 0x%02h once the engine is idle", value));
    expect_fifo_free(CmdFifoDepth, "engine idle");
    table_read(TableDstTrie, index, TrieImageBits / 32, readback);
    for (int unsigned k = 0; k < TrieImageBits / 32; k++)
      check(readback[32*k+:32] == word[32*k+:32],
            $sformatf("trie word read back, word %0d 0x%08h, expected 0x%08h", k,
                      readback[32*k+:32], word[32*k+:32]));
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h after the trie word write", value));

    // Overflow a frozen FIFO, then write ones only where STATUS holds zeros
    note("STATUS 0x0E with only overflow set, then 0x1F, FIFO full under a drain");
    freeze_engine();
    q.delete();
    for (int unsigned i = 0; i <= CmdFifoDepth; i++)
      q.push_back('{addr: RegDataBase + 12'(4 * (i % 2)), data: 32'hF10D_0000 | 32'(i)});
    stream_blind(q);
    wait_writes_idle();
    read_status(value);
    check(value == 32'h1, $sformatf("STATUS 0x%02h after 65 pushes, expected 0x01", value));
    expect_fifo_free(0, "after the overflow");
    reg_write(RegStatus, 32'hE);
    read_status(value);
    check(value == 32'h1, $sformatf("STATUS 0x%02h after writing 0x0E, expected 0x01", value));
    expect_fifo_free(0, "after STATUS 0x0E");
    axi_write(RegCmd, cmd_word(OpWrite, TableAction, marker_index, 1'b0), resp);
    check(resp == RespSlverr, $sformatf("CMD push into the kept full FIFO answered %0d", resp));

    // Clear the overflow, which must empty the FIFO and the staging buffer
    reg_write(RegStatus, 32'h1F);
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h after writing 0x1F over the overflow", value));
    expect_fifo_free(CmdFifoDepth, "after the flush");
    reg_write(RegCmd, cmd_word(OpWrite, TableAction, marker_index, 1'b0));
    expect_fifo_free(CmdFifoDepth - 1, "WRITE behind the flush");
    thaw_engine();
    table_read(TableAction, marker_index, 2, readback);
    check(readback[63:0] == 0,
          $sformatf("action written behind the flush holds 0x%016h, expected the cleared staging 0",
                    readback[63:0]));
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h after the WRITE behind the flush", value));

    // Write a clear command error bit while another one is set
    note("STATUS 0x04 while only invalid command is set");
    reg_write(RegCmd, raw_cmd_word(6, 32'(TableAction), 0));
    wait_engine_idle();
    read_status(value);
    check(value == 32'h2, $sformatf("STATUS 0x%02h after an invalid opcode", value));
    reg_write(RegStatus, 32'h4);
    read_status(value);
    check(value == 32'h2, $sformatf("STATUS 0x%02h after writing 0x04, expected 0x02", value));
    q.delete();
    push_write(q, TableAction, kept_index, StagingBits'(64'h0BAD), ActionImageBits);
    stream(q);
    wait_engine_idle();
    read_status(value);
    check(value == 32'hA, $sformatf("STATUS 0x%02h behind the kept error, expected 0x0A", value));
    reg_write(RegStatus, 32'hA);
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h after clearing 0x0A", value));
    table_read(TableAction, kept_index, 2, readback);
    check(readback[63:0] == kept, $sformatf("action %0d holds 0x%016h behind the kept error",
                                            kept_index, readback[63:0]));
  endtask

  // Recover from a command error, from the last write response to a clear STATUS
  task automatic recover_command_error(output bit epoch_now, output logic [31:0] first_status);
    logic [31:0] engine;
    logic [31:0] status;
    int unsigned rounds = 0;
    first_status = '0;
    wait_writes_idle();
    do begin
      wait_engine_idle();
      reg_read(RegEngine, engine);
      read_status(status);
      if (rounds == 0) first_status = status;
      note($sformatf("recovery round %0d: ENGINE 0x%02h, STATUS 0x%02h", rounds, engine, status));
      reg_write(RegStatus, status);
      read_status(status);
      rounds++;
    end while ((status & 32'(CommandErrorMask)) != 0 && rounds < 8);
    check((status & 32'(CommandErrorMask)) == 0,
          $sformatf("STATUS 0x%02h after %0d recovery rounds", status, rounds));
    epoch_now = engine[EngineEpoch];

    // Tell the scoreboard whether the FLIP of the failed update ran
    if (epoch_now != sb_epoch) sb_flip_confirmed();
    else sb_flip_cancelled_now();
  endtask

  // Push writes under a held BREADY until the engine raises a command error
  task automatic push_until_error(cay_axi_write_t q[$], string what);
    int unsigned first = write_next_id;
    logic [31:0] status;
    longint unsigned start;
    hold_bready(5000);
    @(posedge clk);
    stream_blind(q);
    start = cycle;
    do begin
      read_status(status);
      if ((status & 32'(CommandErrorMask)) == 0) wait_cycles(8);
    end while ((status & 32'(CommandErrorMask)) == 0 && cycle - start < 4000);
    check((status & 32'(CommandErrorMask)) != 0, $sformatf("%s: no command error raised", what));
    check(write_sent - first == 4 && write_done == first,
          $sformatf("%s: %0d writes accepted and %0d answered under BREADY low, expected 4 and 0",
                    what, write_sent - first, write_done - first));
    note($sformatf("%s: STATUS 0x%02h with %0d writes in the window and %0d still offered", what,
                   status, write_sent - first, q.size() - (write_sent - first)));
    hold_bready(0);
  endtask

  // Command errors raised while later writes of the update wait behind a held BREADY
  task automatic test_axi_recovery_held();
    cay_rule_set next;
    cay_axi_write_t update[$];
    cay_axi_write_t failing[$];
    cay_axi_write_t ahead[$];
    cay_axi_write_t retire[$];
    logic [StagingBits-1:0] readback;
    logic [StagingBits-1:0] entry;
    logic [31:0] value;
    logic [31:0] first_status;
    logic [63:0] default_action = 64'hA1A1_0000_0000_0001;
    logic [63:0] rule_action = 64'hB1B1_0000_0000_000A;
    bit start_epoch;
    bit epoch_now;

    set_knobs(0, 0, 0, 0, 1);
    wait_ready();

    // Fail the update ahead of its FLIP, with DATA 1 and the first WRITE in the buffers
    note("invalid command as the second write of an update, BREADY held");
    reg_read(RegEngine, value);
    start_epoch = value[EngineEpoch];
    next = empty_set(default_action);
    next.rules[10] = vrf_rule(5, rule_action);
    push_write(update, TableDefaultAction, 0, StagingBits'(default_action), ActionImageBits);
    push_write(update, TableAction, 10, StagingBits'(rule_action), ActionImageBits);
    push_write(update, TableRule, 10, rule_image(next.rules[10], 1'b1), RuleImageBits);
    failing = update;
    failing.insert(1, '{addr: RegCmd, data: raw_cmd_word(7, 0, 0)});
    push_flip(failing);
    sb_prepare_flip(next);
    push_until_error(failing, "before the FLIP");
    recover_command_error(epoch_now, first_status);
    check(first_status == 32'hA, $sformatf("STATUS 0x%02h once idle, expected 0x0A", first_status));
    check(epoch_now == start_epoch, "the FLIP behind the error ran");

    // Resend the whole update under random BREADY stalls
    note("whole update sent again");
    set_knobs(30, 20, 40, 0, 8);
    run_update(update, no_writes, next);
    set_knobs(0, 0, 0, 0, 1);
    reg_read(RegEngine, value);
    check(value[EngineEpoch] != start_epoch, "epoch did not move with the resent update");
    table_read(TableDefaultAction, 0, 2, readback);
    check(readback[63:0] == default_action, $sformatf("default action 0x%016h after the resend",
                                                      readback[63:0]));
    table_read(TableAction, 10, 2, readback);
    check(readback[63:0] == rule_action, $sformatf("action 10 0x%016h after the resend",
                                                   readback[63:0]));
    send_keys(next.rules[10], 30);
    send_keys(any_rule(0), 30);
    wait_results();
    check(rule_hits[10] >= 15, $sformatf("rule 10 hit by %0d of 30 keys after the recovery",
                                         rule_hits[10]));

    // Fail the retire writes behind a FLIP, which runs
    note("range error behind the FLIP, retire writes in the buffers, BREADY held");
    reg_read(RegEngine, value);
    start_epoch = value[EngineEpoch];
    next = sb_set[sb_epoch].clone();
    next.default_action = 64'hA2A2_0000_0000_0002;
    push_write(ahead, TableDefaultAction, 0, StagingBits'(next.default_action), ActionImageBits);
    stream(ahead);
    entry = result_image(2'b11, label_of(20'hABCDE, 20), label_of(20'hABCDE, 20));
    push_write(retire, TableDstResult, 200, entry, ResultImageBits);
    push_write(retire, TableDstResult, 201, entry ^ StagingBits'(20'h1), ResultImageBits);
    failing.delete();
    push_flip(failing);
    push_raw_cmd(failing, raw_cmd_word(32'(OpWrite), 32'(TableDefaultMask), 1));
    failing = {failing, retire};
    sb_prepare_flip(next);
    push_until_error(failing, "behind the FLIP");
    recover_command_error(epoch_now, first_status);
    check(first_status == 32'hC, $sformatf("STATUS 0x%02h once idle, expected 0x0C", first_status));
    check(epoch_now != start_epoch, "the FLIP ahead of the error did not run");

    // Send only the retire writes again
    note("retire writes sent again");
    set_knobs(30, 20, 40, 0, 8);
    stream(retire);
    wait_engine_idle();
    set_knobs(0, 0, 0, 0, 1);
    table_read(TableDstResult, 200, 2, readback);
    check(readback[51:0] == entry[51:0], $sformatf("result 200 0x%013h after the resend",
                                                   readback[51:0]));
    table_read(TableDstResult, 201, 2, readback);
    check(readback[51:0] == (entry[51:0] ^ 52'h1), $sformatf("result 201 0x%013h after the resend",
                                                             readback[51:0]));
    send_keys(any_rule(0), 30);
    wait_results();
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h at the end", value));
  endtask

  // A READ held behind two write responses while the previous READ's data is valid
  task automatic test_axi_readback_poll_held();
    logic [63:0] first = 64'hA0A0_1111_A0A0_2222;
    logic [63:0] second = 64'hB0B0_3333_B0B0_4444;
    logic [63:0] pair;
    logic [31:0] engine;
    logic [1:0] resp;
    int unsigned base;
    int unsigned read_id;
    int unsigned polls;
    longint unsigned start;

    set_knobs(0, 0, 0, 0, 1);
    wait_ready();
    table_write(TableAction, ReviewAction, StagingBits'(first), ActionImageBits);
    table_write(TableAction, ReviewAction + 1, StagingBits'(second), ActionImageBits);
    wait_engine_idle();

    for (int unsigned variant = 0; variant < 2; variant++) begin
      if (variant == 0) note("READ B queued behind two held write responses");
      else note("READ B executed at once, its response held");
      read_until_valid(TableAction, ReviewAction, "READ A");
      read_pair(pair);
      check(pair == first, $sformatf("READ A returned 0x%016h", pair));

      // Hold BREADY and push READ B, behind two IRQ_ENABLE writes in the first variant
      base = write_next_id;
      hold_bready(400);
      @(posedge clk);
      if (variant == 0) begin
        void'(axi_push(RegIrqEnable, 32'h0));
        void'(axi_push(RegIrqEnable, 32'h0));
      end
      read_id = axi_push(RegCmd, cmd_word(OpRead, TableAction, ReviewAction + 1, 1'b0));
      wait_cycles(80);
      check(write_sent == write_next_id && write_done == base,
            $sformatf("%0d writes accepted and %0d answered under BREADY low",
                      write_sent - base, write_done - base));

      // Poll before the response, which the host must not rely on
      reg_read(RegEngine, engine);
      read_pair(pair);
      if (variant == 0) begin
        check(!write_exec_cycle.exists(read_id), "READ B executed behind two waiting responses");
        check(engine[EngineReadback] && pair == first,
              $sformatf("ENGINE 0x%02h and READBACK 0x%016h before READ B executed, expected A's",
                        engine, pair));
      end else if (engine[EngineReadback])
        check(pair == second, $sformatf("READBACK 0x%016h with READ B executed", pair));
      note($sformatf("poll before the response: read-back valid %0b, READBACK 0x%016h",
                     engine[EngineReadback], pair));

      // Take the response, then poll
      hold_bready(0);
      wait_write(read_id, resp);
      check(resp == RespOkay, $sformatf("READ B answered %0d", resp));
      start = cycle;
      polls = 0;
      do begin
        reg_read(RegEngine, engine);
        polls++;
      end while (!engine[EngineReadback] && cycle - start < 5000);
      check(engine[EngineReadback], "read-back valid never set for READ B");
      read_pair(pair);
      note($sformatf("read-back valid seen at poll %0d after the response, READBACK 0x%016h", polls,
                     pair));
      check(pair == second, $sformatf("READBACK 0x%016h after READ B's response, expected 0x%016h",
                                      pair, second));
      wait_engine_idle();
    end
  endtask

  // READBACK reads held by RREADY around the next READ
  task automatic test_axi_readback_pair_held();
    logic [63:0] first = 64'hA5A5_0001_5A5A_0002;
    logic [63:0] second = 64'hC3C3_0003_3C3C_0004;
    logic [63:0] pair;
    logic [31:0] engine;
    logic [1:0] resp;
    int unsigned engine_id;
    int unsigned low_id;
    int unsigned high_id;
    int unsigned hold[3] = '{1, 12, 60};
    longint unsigned start;

    set_knobs(0, 0, 0, 0, 1);
    wait_ready();
    table_write(TableAction, ReviewAction + 2, StagingBits'(first), ActionImageBits);
    table_write(TableAction, ReviewAction + 3, StagingBits'(second), ActionImageBits);
    wait_engine_idle();

    // Push the next READ only once both READBACK words have returned
    foreach (hold[i]) begin
      note($sformatf("READBACK 0 and 1 under RREADY held %0d cycles, next READ after their data",
                     hold[i]));
      read_until_valid(TableAction, ReviewAction + 2, "READ A");
      hold_rready(hold[i]);
      @(posedge clk);
      low_id  = axi_read_push(RegReadbackBase);
      high_id = axi_read_push(RegReadbackBase + 12'd4);
      wait_pair(low_id, high_id, pair);
      check(pair == first, $sformatf("pair 0x%016h for READ A, expected 0x%016h", pair, first));
      read_until_valid(TableAction, ReviewAction + 3, "READ B");
      read_pair(pair);
      check(pair == second, $sformatf("pair 0x%016h for READ B, expected 0x%016h", pair, second));
    end

    // Execute both READBACK reads, then push the next READ with their data still held
    note("READBACK 0 and 1 executed, next READ pushed while RREADY holds their data");
    read_until_valid(TableAction, ReviewAction + 2, "READ A");
    hold_rready(2000);
    @(posedge clk);
    low_id  = axi_read_push(RegReadbackBase);
    high_id = axi_read_push(RegReadbackBase + 12'd4);
    start   = cycle;
    while (!read_exec_cycle.exists(high_id) && cycle - start < 100) @(posedge clk);
    check(read_exec_cycle.exists(high_id), "READBACK 1 not executed with one response waiting");
    reg_write(RegCmd, cmd_word(OpRead, TableAction, ReviewAction + 3, 1'b0));
    wait_cycles(200);
    hold_rready(0);
    wait_pair(low_id, high_id, pair);
    check(pair == first, $sformatf("held pair 0x%016h, expected READ A's 0x%016h", pair, first));
    reg_read(RegEngine, engine);
    check(engine[EngineReadback], $sformatf("ENGINE 0x%02h after READ B", engine));
    read_pair(pair);
    check(pair == second, $sformatf("pair 0x%016h for READ B, expected 0x%016h", pair, second));

    // Let READBACK 1 wait in the AR buffer behind two held responses, then push the next READ
    note("ENGINE, READBACK 0 and READBACK 1 under RREADY held, next READ pushed before their data");
    read_until_valid(TableAction, ReviewAction + 2, "READ A");
    hold_rready(2000);
    @(posedge clk);
    engine_id = axi_read_push(RegEngine);
    low_id = axi_read_push(RegReadbackBase);
    high_id = axi_read_push(RegReadbackBase + 12'd4);
    wait_cycles(20);
    check(read_exec_cycle.exists(low_id) && !read_exec_cycle.exists(high_id),
          "READBACK 0 not executed or READBACK 1 executed behind two waiting responses");
    reg_write(RegCmd, cmd_word(OpRead, TableAction, ReviewAction + 3, 1'b0));
    wait_cycles(200);
    hold_rready(0);
    wait_read(engine_id, engine, resp);
    wait_pair(low_id, high_id, pair);
    check(engine[EngineReadback], $sformatf("ENGINE 0x%02h read ahead of READ B", engine));
    check(pair == {second[63:32], first[31:0]},
          $sformatf("pair 0x%016h, expected A's low word with B's high word 0x%016h", pair,
                    {second[63:32], first[31:0]}));
    note($sformatf("pair read across the next READ: 0x%016h", pair));
  endtask

  // WSTRB and PROT driven at several values, none of which may matter
  task automatic test_axi_wstrb_prot();
    logic [3:0] strobes[6] = '{4'h0, 4'h1, 4'h6, 4'h8, 4'hE, 4'hF};
    logic [StagingBits-1:0] readback;
    logic [63:0] action;
    logic [31:0] value;

    set_knobs(0, 0, 0, 0, 1);
    wait_ready();
    foreach (strobes[i]) begin
      wstrb  = strobes[i];
      awprot = 3'(i + 2);
      arprot = 3'(7 - i);
      note($sformatf("WSTRB 0x%1h, AWPROT %0d, ARPROT %0d", wstrb, awprot, arprot));
      reg_write(RegIrqEnable, 32'hFFFF_FFE0 | (32'h15 ^ 32'(i)));
      reg_read(RegIrqEnable, value);
      check(value == (32'h15 ^ 32'(i)), $sformatf("IRQ_ENABLE 0x%08h, expected 0x%02h", value,
                                                  32'h15 ^ 32'(i)));
      action = {32'hD1D2_D3D4 ^ 32'(i), 32'hE1E2_E3E4 ^ 32'(i)};
      table_write(TableAction, ReviewAction + 4 + i, StagingBits'(action), ActionImageBits);
      table_read(TableAction, ReviewAction + 4 + i, 2, readback);
      check(readback[63:0] == action, $sformatf("action 0x%016h, expected 0x%016h", readback[63:0],
                                                action));
      reg_read(RegId, value);
      check(value == IdValue, $sformatf("ID 0x%08h", value));
    end
    wstrb  = 4'hF;
    awprot = '0;
    arprot = '0;
  endtask

  task automatic run_axi_review_test(string name);
    case (name)
      "axi_status_no_flush": test_axi_status_no_flush();
      "axi_recovery_held": test_axi_recovery_held();
      "axi_readback_poll_held": test_axi_readback_poll_held();
      "axi_readback_pair_held": test_axi_readback_pair_held();
      "axi_wstrb_prot": test_axi_wstrb_prot();
      default: run_axi_timing_test(name);
    endcase
  endtask
