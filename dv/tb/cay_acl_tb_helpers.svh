// Table images and update helpers

  cay_host host;
  cay_axi_write_t no_writes[$];
  longint unsigned reset_release_cycle;

  // Directed table images
  function automatic bit [15:0] port_care(bit [15:0] lo, bit [15:0] hi, output bit [15:0] value);
    bit [15:0] care;
    if (lo == 16'd0 && hi == 16'hFFFF) care = '0;
    else if (lo == hi) care = '1;
    else care = ~(hi - lo);
    value = lo & care;
    return care;
  endfunction

  // Rule image for a rule whose address match is at most one destination label
  function automatic logic [StagingBits-1:0] rule_image(cay_raw_rule r, bit valid,
                                                       logic [LabelWidth-1:0] dst_label = '0,
                                                       int unsigned dst_len = 0);
    cay_rule_write_t w;
    bit [15:0] value;
    w = '0;
    w.valid = valid;
    if (dst_len > 0) w.label_care.dst = ~(LabelWidth'(0)) << (LabelWidth - dst_len);
    w.label_value.dst = dst_label & w.label_care.dst;
    w.care.src_port = port_care(r.sport_lo, r.sport_hi, value);
    w.value.src_port = value;
    w.care.dst_port = port_care(r.dport_lo, r.dport_hi, value);
    w.value.dst_port = value;
    w.care.next_hdr = r.next_hdr_mask;
    w.value.next_hdr = r.next_hdr_value & r.next_hdr_mask;
    w.care.tcp_flags = r.tcp_flags_mask;
    w.value.tcp_flags = r.tcp_flags_value & r.tcp_flags_mask;
    w.care.dscp = r.dscp_mask;
    w.value.dscp = r.dscp_value & r.dscp_mask;
    w.care.vrf = r.vrf_mask;
    w.value.vrf = r.vrf_value & r.vrf_mask;
    return StagingBits'(w);
  endfunction

  function automatic cay_raw_rule vrf_rule(int unsigned vrf, bit [63:0] action);
    cay_raw_rule r = any_rule(action);
    r.vrf_value = 10'(vrf);
    r.vrf_mask  = 10'h3FF;
    return r;
  endfunction

  // Root holding one /8 destination prefix with result index zero
  function automatic logic [StagingBits-1:0] root_slash8_image(bit [7:0] first_byte);
    cay_trie_root_t root;
    int unsigned bit_index = 254 + first_byte;
    root = '0;
    root.valid = 1'b1;
    root.node.internal[bit_index] = 1'b1;
    root.node.result_base[bit_index/64] = '0;
    return StagingBits'(root);
  endfunction

  // Root whose child under one byte is a stage-1 node
  function automatic logic [StagingBits-1:0] root_child_image(bit [7:0] first_byte);
    cay_trie_root_t root;
    root = '0;
    root.valid = 1'b1;
    root.node.external[first_byte] = 1'b1;
    root.node.chunk[first_byte/64].stage = StageIndexWidth'(1);
    root.node.chunk[first_byte/64].kind = ChildNode;
    root.node.chunk[first_byte/64].base = '0;
    return StagingBits'(root);
  endfunction

  function automatic logic [StagingBits-1:0] result_image(bit [1:0] valid,
                                                         cay_label_t half0, cay_label_t half1);
    cay_trie_result_t entry;
    entry.valid = valid;
    entry.half[0] = half0;
    entry.half[1] = half1;
    return StagingBits'(entry);
  endfunction

  function automatic cay_label_t label_of(logic [LabelWidth-1:0] label, int unsigned len);
    cay_label_t l;
    l.len = LabelLenWidth'(len);
    l.label = label;
    return l;
  endfunction

  function automatic logic [StagingBits-1:0] empty_node_image(bit [1:0] valid);
    cay_trie_node_t node;
    node = '0;
    node.word_kind = WordNode;
    node.valid = valid;
    node.depth = StageIndexWidth'(1);
    return StagingBits'(node);
  endfunction

  function automatic void push_write(ref cay_axi_write_t q[$], input cay_table_e table_id,
                                     input int unsigned index, input logic [StagingBits-1:0] image,
                                     input int unsigned bits);
    push_table_write(q, table_id, index, image, bits);
  endfunction

  function automatic void push_raw_cmd(ref cay_axi_write_t q[$], input logic [31:0] word);
    cay_axi_write_t w;
    w.addr = RegCmd;
    w.data = word;
    q.push_back(w);
  endfunction

  // Wait for ENGINE to show the other epoch and tell the scoreboard
  task automatic wait_flip(output bit moved, input int unsigned limit = 600000);
    logic [31:0] engine;
    longint unsigned start = cycle;
    bit target = !sb_epoch;
    moved = 1'b0;
    while (cycle - start < limit) begin
      reg_read(RegEngine, engine);
      if (engine[EngineEpoch] == target) begin
        moved = 1'b1;
        sb_flip_confirmed();
        return;
      end
      wait_cycles(4);
    end
    fail($sformatf("epoch did not move to %0d within %0d cycles", target, limit));
  endtask

  // Stream an update with its FLIP, confirm the flip and let the engine finish
  task automatic run_update(cay_axi_write_t ahead[$], cay_axi_write_t behind[$], cay_rule_set next);
    cay_axi_write_t flip[$];
    bit moved;
    push_flip(flip);
    sb_prepare_flip(next);
    stream(ahead);
    stream(flip);
    fork
      stream(behind);
      wait_flip(moved);
    join
    wait_engine_idle();
  endtask

  // Load a rule set through the host
  task automatic load_set(cay_rule_set set, output bit ok);
    string reason;
    cay_axi_write_t ahead[$];
    cay_axi_write_t behind[$];
    ok = host.stage(set, reason);
    if (!ok) begin
      fail($sformatf("host rejected a set of %0d rules: %s", set.count(), reason));
      return;
    end
    host.emit_before_flip(ahead);
    host.emit_after_flip(behind);
    note($sformatf("update: %0d rules, %0d writes before the FLIP (%0d slots), %0d after",
                   set.count(), ahead.size(), count_slots(ahead), behind.size()));
    run_update(ahead, behind, set);
    host.flipped();
  endtask

  // Check a STATUS value and clear the command errors
  task automatic expect_status(logic [31:0] expected, string what);
    logic [31:0] status;
    wait_engine_idle();
    read_status(status);
    check(status == expected, $sformatf("%s: STATUS 0x%02h, expected 0x%02h", what, status,
                                        expected));
    if (status != 0) reg_write(RegStatus, status);
    read_status(status);
    check(status == 0, $sformatf("%s: STATUS 0x%02h after clearing", what, status));
  endtask

  // Push one command and check the error it raises
  task automatic expect_command_error(logic [31:0] word, int unsigned status_bit, string what);
    reg_write(RegCmd, word);
    expect_status(32'(1) << status_bit, what);
  endtask

  // Keys built from one rule, sent back to back
  task automatic send_keys(cay_raw_rule r, int unsigned count);
    cay_raw_rule saved[$] = source_rules;
    source_rules.delete();
    source_rules.push_back(r);
    for (int unsigned i = 0; i < count; i++) key_script.push_back(make_key());
    source_rules = saved;
  endtask

  // Present a key, a read and a write from the first cycle after reset
  task automatic reset_with_first_access(int unsigned hold = 5);
    logic [31:0] engine;
    logic [1:0] resp;
    logic [1:0] write_answer;
    int unsigned id;
    longint unsigned wait_cycles_seen;

    note($sformatf("reset for %0d cycles", hold));
    source_on = 1'b0;
    #2;
    rst_n = 1'b0;
    reset_count++;
    sb_reset();
    key_script.delete();
    send_keys(any_rule(0), 1);
    repeat (hold) @(posedge clk);
    sink_stall = 1'b0;
    sink_ready_percent = 100;
    rst_n <= 1'b1;
    @(posedge clk);
    reset_release_cycle = cycle;

    fork
      axi_read(RegEngine, engine, resp);
      begin
        id = axi_push(RegIrqEnable, 32'h0);
        wait_write(id, write_answer);
      end
    join
    wait_results();
    wait_cycles_seen = first_accept_cycle - reset_release_cycle;
    check(write_answer == RespOkay, "first write after reset not OKAY");
    check(engine == 32'h8, $sformatf("first ENGINE read after reset 0x%08h, expected 0x8", engine));
    check(first_ready_cycle == first_accept_cycle,
          $sformatf("an AXI ready rose in cycle %0d, the first key was taken in cycle %0d",
                    first_ready_cycle, first_accept_cycle));
    check(read_taken_cycle == first_accept_cycle,
          $sformatf("first read taken in cycle %0d, first key in cycle %0d", read_taken_cycle,
                    first_accept_cycle));
    check(write_taken_cycle[id] == first_accept_cycle,
          $sformatf("first write taken in cycle %0d, first key in cycle %0d", write_taken_cycle[id],
                    first_accept_cycle));
    note($sformatf("after reset: first key, read and write taken %0d cycles after release",
                   wait_cycles_seen));
    if (CountersEn)
      check(wait_cycles_seen >= RuleCount, "block ready before the counters could have been cleared");
    else check(wait_cycles_seen <= 3, "smallest build slow to leave reset");
  endtask

  task automatic check_clean_state(string when);
    logic [31:0] value;
    reg_read(RegEngine, value);
    check(value == 32'h8, $sformatf("%s: ENGINE 0x%08h", when, value));
    reg_read(RegStatus, value);
    check(value == 0, $sformatf("%s: STATUS 0x%08h", when, value));
    reg_read(RegFifoFree, value);
    check(value == CmdFifoDepth, $sformatf("%s: FIFO_FREE %0d", when, value));
  endtask
