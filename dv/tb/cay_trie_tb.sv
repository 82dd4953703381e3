// Label trie unit testbench

module cay_trie_tb;

  import cay_acl_pkg::*;
  import cay_trie_tb_pkg::*;

  localparam int unsigned Depth = AtAssembly - AtTrie;
  localparam int unsigned RingSize = 64;
  localparam int unsigned SetSize = 160;
  localparam int unsigned StageStep = LatTrieStages / StageCount;

  typedef struct packed {
    logic             valid;
    logic [1:0]       known;
    cay_label_t [1:0] walk;
    logic [1:0]       fault;
    logic [1:0]       lpm_on;
    cay_label_t [1:0] lpm;
  } expect_t;

  // Stages that the walk of a key or a slot marker reaches
  typedef struct packed {
    logic [1:0]                 key;
    logic [1:0][StageCount-1:0] walk;
    logic [1:0][StageCount-1:0] open;
    logic [1:0][StageCount-1:0] slot;
  } reach_t;

  typedef struct packed {
    logic                      on;
    logic [1:0][AddrWidth-1:0] addr;
    logic                      epoch;
  } focus_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic test_en_i = 1'b0;
  logic epoch_i;
  logic retire_i;
  cay_pipe_ctl_t ctl_i;
  logic [1:0][AddrWidth-1:0] addr_i;
  logic slot_load_i;
  cay_slot_ctl_t slot_ctl_i;
  logic [TrieSlotBits-1:0] slot_data_i;
  cay_label_t [1:0] label_o;
  logic [1:0] rd_valid_o;
  logic [1:0][TrieReadBits-1:0] rd_data_o;
  logic [1:0] epoch_fault_o;

  always #1 clk_i = ~clk_i;

  // Source and destination tries, loaded from one engine
  cay_label_trie #(
      .Direction(1'b0)
  ) u_src (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_en_i),
      .epoch_i      (epoch_i),
      .ctl_i        (ctl_i),
      .addr_i       (addr_i[0]),
      .label_o      (label_o[0]),
      .slot_load_i  (slot_load_i),
      .slot_ctl_i   (slot_ctl_i),
      .slot_data_i  (slot_data_i),
      .retire_i     (retire_i),
      .rd_valid_o   (rd_valid_o[0]),
      .rd_data_o    (rd_data_o[0]),
      .epoch_fault_o(epoch_fault_o[0])
  );

  cay_label_trie #(
      .Direction(1'b1)
  ) u_dst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_en_i),
      .epoch_i      (epoch_i),
      .ctl_i        (ctl_i),
      .addr_i       (addr_i[1]),
      .label_o      (label_o[1]),
      .slot_load_i  (slot_load_i),
      .slot_ctl_i   (slot_ctl_i),
      .slot_data_i  (slot_data_i),
      .retire_i     (retire_i),
      .rd_valid_o   (rd_valid_o[1]),
      .rd_data_o    (rd_data_o[1]),
      .epoch_fault_o(epoch_fault_o[1])
  );

  // Stage SRAM enables of both tries
  logic [1:0][StageCount-1:1] stage_ce;
  logic [1:0][StageCount-1:1] stage_we;

  for (genvar s = 1; s < StageCount; s++) begin : gen_probe
    assign stage_ce[0][s] = u_src.gen_stage[s].u_stage.u_sram.ce_i;
    assign stage_we[0][s] = u_src.gen_stage[s].u_stage.u_sram.we_i;
    assign stage_ce[1][s] = u_dst.gen_stage[s].u_stage.u_sram.ce_i;
    assign stage_we[1][s] = u_dst.gen_stage[s].u_stage.u_sram.we_i;
  end

  // Model and reference state
  trie_shadow shadow[2];
  trie_builder builder[2];
  prefix_t lpm_set[2][2][$];
  prefix_t key_set[2][$];
  bit [1:0] lpm_on;
  expect_t ring[RingSize];
  reach_t reach_ring[RingSize];

  // Stimulus state
  longint cycle;
  int unsigned key_rate;
  bit slot_pause;
  slot_op_t slot_queue[$];
  focus_t focus_queue[$];
  slot_op_t current_op;
  focus_t current_focus;
  int unsigned hold;
  longint marker_cycle;
  bit retire_request;
  bit read_pending;
  bit [1:0] read_expected;
  bit [1:0] read_seen;
  logic [1:0][TrieReadBits-1:0] read_data;

  // Results
  int unsigned errors;
  int unsigned keys_checked;
  int unsigned lpm_checked;
  int unsigned unknown_walks;
  int unsigned faults_seen;
  int unsigned hits_seen;
  int unsigned reads_checked;
  int unsigned zero_matches;
  int unsigned host_matches;
  int unsigned length_class[8];
  int unsigned nodes_built;
  int unsigned leaves_built;
  int unsigned skips_built;
  int unsigned jumps_built;
  int unsigned only_children_built;
  int unsigned depth15_built;
  int unsigned walk_reads[2];
  int unsigned slot_accesses;
  int unsigned reads_off;
  int unsigned stage_errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // Draw an address inside, just outside or away from a prefix
  function automatic logic [AddrWidth-1:0] key_addr(int unsigned dir);
    prefix_t p;
    logic [AddrWidth-1:0] noise = random_addr();
    int unsigned choice = $urandom_range(0, 99);
    if (key_set[dir].size() == 0 || choice < 10) return noise;
    p = key_set[dir][$urandom_range(0, key_set[dir].size()-1)];
    if (choice < 50 || p.len == 0) return p.value | (noise & ~prefix_mask(p.len));
    if (choice < 75) begin
      logic [AddrWidth-1:0] value = p.value | (noise & ~prefix_mask(p.len));
      value[128-p.len] = !value[128-p.len];
      return value;
    end
    if (choice < 85) begin
      logic [AddrWidth-1:0] value = p.value | (noise & ~prefix_mask(p.len));
      int unsigned position = $urandom_range(0, p.len - 1);
      value[127-position] = !value[127-position];
      return value;
    end
    if (choice < 92) return p.value;
    return p.value | ~prefix_mask(p.len);
  endfunction

  // Expected label of a key from the walk of the shadow and from the prefix list
  function automatic expect_t expect_key(logic [1:0][AddrWidth-1:0] addr, logic epoch,
                                         output reach_t reach);
    expect_t e = '0;
    e.valid = 1'b1;
    reach   = '0;
    for (int unsigned dir = 0; dir < 2; dir++) begin
      visit_t path[$];
      int result;
      int length;
      bit fault;
      e.known[dir]   = shadow[dir].walk(addr[dir], epoch, e.walk[dir], fault, result, path);
      e.fault[dir]   = fault;

      // Mark the stages read, and leave the stages after an unwritten word open
      reach.key[dir] = 1'b1;
      foreach (path[i]) reach.walk[dir][path[i].stage] = 1'b1;
      if (!e.known[dir]) begin
        int unsigned last = (path.size() > 0) ? int'(path[$].stage) : 0;
        reach.open[dir] = ~((StageCount'(1) << (last + 1)) - 1);
      end
      e.lpm_on[dir] = lpm_on[epoch];
      e.lpm[dir] = lpm(lpm_set[dir][epoch], addr[dir], epoch, length);
      if (lpm_on[epoch] && length >= 0) begin
        if (length == 0) zero_matches++;
        else length_class[length%8]++;
        if (length == 128) host_matches++;
      end
    end
    return e;
  endfunction

  // Compare what leaves the tries this cycle
  task automatic check_outputs();
    expect_t e = ring[int'(cycle%RingSize)];
    for (int unsigned dir = 0; dir < 2; dir++) begin
      if (e.valid) begin
        keys_checked++;
        if (!e.known[dir]) begin
          unknown_walks++;
        end else if (label_o[dir] != e.walk[dir] || epoch_fault_o[dir] != e.fault[dir]) begin
          fail($sformatf(
               "dir %0d label %0d/%h fault %0d, walk expects %0d/%h fault %0d",
               dir,
               label_o[dir].len,
               label_o[dir].label,
               epoch_fault_o[dir],
               e.walk[dir].len,
               e.walk[dir].label,
               e.fault[dir]
               ));
        end
        if (e.lpm_on[dir]) begin
          lpm_checked++;
          if (label_o[dir] != e.lpm[dir] || epoch_fault_o[dir]) begin
            fail($sformatf(
                 "dir %0d label %0d/%h fault %0d, prefix list expects %0d/%h",
                 dir,
                 label_o[dir].len,
                 label_o[dir].label,
                 epoch_fault_o[dir],
                 e.lpm[dir].len,
                 e.lpm[dir].label
                 ));
          end
        end
        if (epoch_fault_o[dir]) faults_seen++;
        if (label_o[dir].len != 0) hits_seen++;
      end else if (epoch_fault_o[dir]) begin
        fail($sformatf("dir %0d fault pulse without a key", dir));
      end

      if (rd_valid_o[dir]) begin
        if (!read_pending || !read_expected[dir] || read_seen[dir]) begin
          fail($sformatf("dir %0d unexpected read return", dir));
        end else if (rd_data_o[dir] != read_data[dir]) begin
          fail($sformatf("dir %0d read data differs from what was written", dir));
        end
        read_seen[dir] = 1'b1;
        reads_checked++;
      end else if (rd_data_o[dir] != '0) begin
        fail($sformatf("dir %0d read data not zero while idle", dir));
      end
    end
  endtask

  // Name what reaches a stage
  function automatic string stage_user(reach_t r, int unsigned dir, int unsigned s);
    if (r.slot[dir][s]) return "slot";
    if (r.walk[dir][s]) return "walk into it";
    if (r.key[dir]) return "key that does not walk into it";
    return "bubble";
  endfunction

  // Match every stage SRAM enable with a walk or slot marker that reaches the
  // stage in this cycle
  task automatic check_stage_reads();
    for (int unsigned dir = 0; dir < 2; dir++) begin
      for (int unsigned s = 1; s < StageCount; s++) begin
        reach_t r = reach_ring[int'((cycle+RingSize-StageStep*s)%RingSize)];
        bit walk = r.walk[dir][s];
        bit slot = r.slot[dir][s];
        bit read = stage_ce[dir][s] && !stage_we[dir][s];
        bit write = stage_ce[dir][s] && stage_we[dir][s];

        if (read && walk) walk_reads[dir]++;
        if (stage_ce[dir][s] && slot) slot_accesses++;
        if (r.key[dir] && !walk && !stage_ce[dir][s]) reads_off++;

        if (read && !walk && !slot && !r.open[dir][s]) begin
          stage_errors++;
          fail($sformatf("dir %0d stage %0d SRAM read for a %s", dir, s, stage_user(r, dir, s)));
        end
        if (write && !slot) begin
          stage_errors++;
          fail($sformatf("dir %0d stage %0d SRAM write without a slot", dir, s));
        end
        if ((walk || slot) && !stage_ce[dir][s]) begin
          stage_errors++;
          fail($sformatf(
               "dir %0d stage %0d SRAM not enabled for a %s", dir, s, stage_user(r, dir, s)));
        end
      end
    end
  endtask

  // Start, hold and end slots, then drive this cycle's key, marker or bubble.
  // Slots follow the engine, which picks the next cycle's slot. The op goes out
  // every cycle and the other fields only with a load. Between loads they carry
  // noise that the slot registers must not take.
  task automatic drive_inputs();
    expect_t e = '0;
    reach_t reach = '0;
    bit want_key;
    logic epoch;
    logic [1:0][AddrWidth-1:0] addr;

    retire_i = 1'b0;
    slot_load_i = 1'b0;
    slot_ctl_i.table_id = cay_table_e'($urandom_range(TableClass, TableCounter));
    slot_ctl_i.clear = 1'($urandom_range(0, 1));
    slot_ctl_i.epoch = 1'($urandom_range(0, 1));
    slot_ctl_i.index = CmdIndexWidth'($urandom());
    slot_data_i = random_slot_data();
    if (hold > 0) hold--;
    slot_ctl_i.op = (hold > 0) ? current_op.op : SlotIdle;
    if (hold == 0) begin
      if (read_pending) begin
        for (int unsigned dir = 0; dir < 2; dir++) begin
          if (read_expected[dir] && !read_seen[dir])
            fail($sformatf("dir %0d read not returned", dir));
        end
        read_pending = 1'b0;
      end

      // Load an idle command now and then, as a FLIP does
      slot_load_i = ($urandom_range(0, 7) == 0);
      if (slot_queue.size() > 0 && !slot_pause) begin
        current_op = slot_queue.pop_front();
        current_focus = focus_queue.pop_front();
        slot_load_i = 1'b1;
        slot_ctl_i.op = current_op.op;
        slot_ctl_i.table_id = current_op.table_id;
        slot_ctl_i.clear = 1'b0;
        slot_ctl_i.epoch = current_op.epoch;
        slot_ctl_i.index = current_op.index;
        slot_data_i = current_op.data;
        hold = SlotHoldCycles;
        marker_cycle = cycle + 1 + AtTrie;
        if (current_op.op == SlotRead) begin
          read_pending = 1'b1;
          read_seen = '0;
          for (int unsigned dir = 0; dir < 2; dir++) begin
            logic [TrieReadBits-1:0] data;
            read_expected[dir] = shadow[dir].owns(current_op.table_id);
            void'(shadow[dir].read_data(current_op, data));
            read_data[dir] = data;
          end
        end
      end
    end

    // Copy the current root over the other one
    if (retire_request) begin
      retire_i = 1'b1;
      retire_request = 1'b0;
      shadow[0].retire(epoch_i);
      shadow[1].retire(epoch_i);
    end

    epoch = 1'(($urandom_range(0, 1)));
    addr[0] = key_addr(0);
    addr[1] = key_addr(1);
    want_key = $urandom_range(0, 99) < key_rate;
    if (current_focus.on && cycle != marker_cycle
        && cycle + 2 >= marker_cycle && cycle <= marker_cycle + 2) begin
      want_key = 1'b1;
      epoch = current_focus.epoch;
      addr = current_focus.addr;
    end

    addr_i = addr;
    if (cycle == marker_cycle) begin
      ctl_i = '{valid: 1'b0, slot: 1'b1, epoch: epoch};
      shadow[0].apply(current_op);
      shadow[1].apply(current_op);
      for (int unsigned dir = 0; dir < 2; dir++) begin
        if (current_op.table_id == shadow[dir].trie_table)
          reach.slot[dir][int'(current_op.index)/StageWords] = 1'b1;
      end
    end else if (want_key) begin
      ctl_i = '{valid: 1'b1, slot: 1'b0, epoch: epoch};
      e = expect_key(addr, epoch, reach);
    end else begin
      ctl_i = '{valid: 1'b0, slot: 1'b0, epoch: epoch};
    end
    ring[int'((cycle+Depth)%RingSize)] = e;
    reach_ring[int'(cycle%RingSize)]   = reach;
  endtask

  task automatic tick();
    @(negedge clk_i);
    cycle++;
    check_stage_reads();
    check_outputs();
    drive_inputs();
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  // Wait until every queued slot has passed the result table
  task automatic drain_slots();
    while (slot_queue.size() > 0 || hold > 0) tick();
    run(Depth + 4);
  endtask

  function automatic void queue_op(slot_op_t op, focus_t focus = '0);
    slot_queue.push_back(op);
    focus_queue.push_back(focus);
  endfunction

  function automatic slot_op_t root_op(int unsigned dir, logic epoch, cay_trie_root_t root);
    slot_op_t op = '0;
    op.op = SlotWrite;
    op.table_id = dir ? TableDstRoot : TableSrcRoot;
    op.epoch = epoch;
    op.data = TrieSlotBits'(root);
    return op;
  endfunction

  // Queue a builder's words and results, adding writes to unrelated tables
  function automatic void queue_image(int unsigned dir);
    foreach (builder[dir].writes[i]) begin
      queue_op(builder[dir].writes[i]);
      if ($urandom_range(0, 15) == 0) begin
        slot_op_t other = '0;
        other.op = SlotWrite;
        other.table_id = cay_table_e'($urandom_range(TableClass, TableCounter));
        if (shadow[0].owns(other.table_id) || shadow[1].owns(other.table_id))
          other.table_id = TableRule;
        other.index = CmdIndexWidth'($urandom_range(0, 2047));
        other.data  = random_slot_data();
        queue_op(other);
      end
    end
  endfunction

  function automatic void note_build(int unsigned dir);
    nodes_built += builder[dir].node_count;
    leaves_built += builder[dir].leaf_count;
    skips_built += builder[dir].skip_count;
    jumps_built += builder[dir].jump_count;
    only_children_built += builder[dir].only_child_count;
    depth15_built += builder[dir].depth15_count;
    $display(
        "[%0d] dir %0d image: %0d prefixes, %0d nodes, %0d leaves, %0d skip nodes, %0d stage jumps, %0d writes",
        cycle, dir, builder[dir].set.size(), builder[dir].node_count, builder[dir].leaf_count,
        builder[dir].skip_count, builder[dir].jump_count, builder[dir].writes.size());
  endfunction

  task automatic build_or_die(int unsigned dir, prefix_t set[$], logic [1:0] mask,
                              int unsigned region);
    if (!builder[dir].build(set, mask, region)) begin
      $display("[%0d] ERROR dir %0d prefix set does not fit its region", cycle, dir);
      $display("TEST FAILED");
      $finish;
    end
    note_build(dir);
  endtask

  task automatic reset_pulse(int unsigned cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    foreach (ring[i]) ring[i] = '0;
    foreach (reach_ring[i]) reach_ring[i] = '0;
    hold = 0;
    read_pending = 1'b0;
    marker_cycle = -1;
    current_focus = '0;
    shadow[0].clear_roots();
    shadow[1].clear_roots();
    ctl_i = '0;
    retire_i = 1'b0;
    slot_load_i = 1'b0;
    slot_ctl_i.op = SlotIdle;
    repeat (cycles) @(negedge clk_i);
    cycle += cycles + 1;
    rst_ni = 1'b1;
    check_stage_reads();
    check_outputs();
    drive_inputs();
  endtask

  prefix_t set_a[2][$];
  prefix_t set_b[2][$];
  prefix_t set_c[2][$];
  cay_trie_root_t root_c[2];
  slot_op_t image_c[2][$];

  task automatic main_sequence();
    int unsigned sample;
    int unsigned changes;

    for (int unsigned dir = 0; dir < 2; dir++) begin
      shadow[dir]  = new(1'(dir));
      builder[dir] = new(1'(dir));
    end
    cycle = 0;
    hold = 0;
    marker_cycle = -1;
    key_rate = 80;
    lpm_on = '0;
    epoch_i = 1'b0;
    retire_i = 1'b0;
    ctl_i = '0;
    addr_i = '0;
    slot_load_i = 1'b0;
    slot_ctl_i = '0;
    slot_data_i = '0;
    current_focus = '0;
    foreach (ring[i]) ring[i] = '0;
    foreach (reach_ring[i]) reach_ring[i] = '0;

    // Reset, then keys on empty roots
    $display("[%0d] reset, keys against empty roots", cycle);
    reset_pulse(4);
    run(300);

    // Load a different set into each epoch
    $display("[%0d] loading one set per epoch", cycle);
    for (int unsigned dir = 0; dir < 2; dir++) begin
      make_set(set_a[dir], SetSize);
      make_set(set_b[dir], SetSize);
      build_or_die(dir, set_a[dir], 2'b01, 0);
      queue_image(dir);
      queue_op(root_op(dir, 1'b0, builder[dir].root));
      build_or_die(dir, set_b[dir], 2'b10, 1);
      queue_image(dir);
      queue_op(root_op(dir, 1'b1, builder[dir].root));
      key_set[dir] = {set_a[dir], set_b[dir]};
    end
    key_rate = 50;
    drain_slots();
    for (int unsigned dir = 0; dir < 2; dir++) begin
      lpm_set[dir][0] = set_a[dir];
      lpm_set[dir][1] = set_b[dir];
    end
    lpm_on   = 2'b11;
    key_rate = 90;
    $display("[%0d] random keys, one set per epoch", cycle);
    run(4000);

    // Read back roots, words and results, and tables the tries do not own
    $display("[%0d] reading back written entries", cycle);
    for (int unsigned dir = 0; dir < 2; dir++) begin
      for (int e = 0; e < 2; e++) begin
        slot_op_t op = root_op(dir, 1'(e), '0);
        op.op = SlotRead;
        queue_op(op);
      end
      repeat (40) begin
        slot_op_t op = builder[dir].writes[$urandom_range(0, builder[dir].writes.size()-1)];
        op.op   = SlotRead;
        op.data = '0;
        queue_op(op);
      end
    end
    repeat (4) begin
      slot_op_t op = '0;
      op.op = SlotRead;
      op.table_id = ($urandom_range(0, 1) == 0) ? TableAction : TableClass;
      op.index = CmdIndexWidth'($urandom_range(0, 15));
      queue_op(op);
    end
    key_rate = 50;
    drain_slots();

    // One image valid in both epochs with a label half for each
    $display("[%0d] loading a set shared by both epochs", cycle);
    lpm_on = 2'b10;
    for (int unsigned dir = 0; dir < 2; dir++) begin
      make_set(set_c[dir], SetSize + 40);
      build_or_die(dir, set_c[dir], 2'b11, 0);
      image_c[dir] = builder[dir].writes;
      root_c[dir]  = builder[dir].root;
      queue_image(dir);
    end
    drain_slots();
    lpm_on = 2'b00;
    for (int unsigned dir = 0; dir < 2; dir++) begin
      queue_op(root_op(dir, 1'b0, root_c[dir]));
      queue_op(root_op(dir, 1'b1, root_c[dir]));
      key_set[dir] = set_c[dir];
    end
    drain_slots();
    for (int unsigned dir = 0; dir < 2; dir++) begin
      lpm_set[dir][0] = set_c[dir];
      lpm_set[dir][1] = set_c[dir];
    end
    lpm_on   = 2'b11;
    key_rate = 95;
    $display("[%0d] random keys, shared set", cycle);
    run(4000);

    // Keys just before and after a slot that changes what they read
    $display("[%0d] keys around slots that rewrite their own path", cycle);
    lpm_on   = 2'b00;
    key_rate = 30;
    changes  = 0;
    repeat (60) begin
      int unsigned dir = $urandom_range(0, 1);
      focus_t focus;
      visit_t path[$];
      cay_label_t label;
      bit fault;
      int result;
      slot_op_t change;
      slot_op_t restore;
      int unsigned kind = $urandom_range(0, 4);
      focus.on = 1'b1;
      focus.epoch = 1'($urandom_range(0, 1));
      for (int unsigned d = 0; d < 2; d++) begin
        prefix_t p = set_c[d][$urandom_range(0, set_c[d].size()-1)];
        focus.addr[d] = p.value | (random_addr() & ~prefix_mask(p.len));
      end
      void'(shadow[dir].walk(focus.addr[dir], focus.epoch, label, fault, result, path));
      change = '0;
      change.op = SlotWrite;
      if (kind == 0 && result >= 0) begin
        cay_trie_result_t entry = shadow[dir].results[result];
        change.table_id = dir ? TableDstResult : TableSrcResult;
        change.index = CmdIndexWidth'(result);
        restore = change;
        restore.data = TrieSlotBits'(entry);
        entry.half[focus.epoch] = random_label();
        change.data = TrieSlotBits'(entry);
      end else if ((kind == 1 || kind == 2) && path.size() > 0) begin
        visit_t v = path[$urandom_range(0, path.size()-1)];
        int unsigned word = v.leaf ? v.index / 4 : v.index;
        int unsigned key = v.stage * StageWords + word;
        logic [TrieWordWidth-1:0] content = shadow[dir].words[key];
        change.table_id = dir ? TableDstTrie : TableSrcTrie;
        change.index = CmdIndexWidth'(key);
        restore = change;
        restore.data = TrieSlotBits'(content);
        if (kind == 2) begin
          content[TrieWordWidth-1] = !content[TrieWordWidth-1];
        end else if (v.leaf) begin
          cay_trie_leaf_word_t leaf_word = content;
          leaf_word.record[v.index%4].valid[focus.epoch] = 1'b0;
          content = leaf_word;
        end else begin
          cay_trie_node_t node = content;
          node.valid[focus.epoch] = 1'b0;
          content = node;
        end
        change.data = TrieSlotBits'(content);
      end else begin
        cay_trie_root_t root = shadow[dir].root[focus.epoch];
        restore = root_op(dir, focus.epoch, root);
        root.valid = 1'b0;
        change = root_op(dir, focus.epoch, root);
      end
      queue_op(change, focus);
      queue_op(restore, focus);
      changes++;
    end
    drain_slots();
    lpm_on   = 2'b11;
    key_rate = 90;
    run(500);

    // Entries missing from one epoch end the walk with a fault
    $display("[%0d] epoch faults on nodes, leaf records and results", cycle);
    lpm_on = 2'b00;
    for (int unsigned dir = 0; dir < 2; dir++) begin
      repeat (60) begin
        slot_op_t op = image_c[dir][$urandom_range(0, image_c[dir].size()-1)];
        logic drop = 1'($urandom_range(0, 1));
        if (op.table_id == TableSrcResult || op.table_id == TableDstResult) begin
          cay_trie_result_t entry = op.data[TrieResultBits-1:0];
          entry.valid[drop] = 1'b0;
          op.data = TrieSlotBits'(entry);
        end else if (op.data[TrieWordWidth-1] == WordLeaf) begin
          cay_trie_leaf_word_t leaf_word = op.data[TrieWordWidth-1:0];
          leaf_word.record[$urandom_range(0, 3)].valid[drop] = 1'b0;
          op.data = TrieSlotBits'(leaf_word);
        end else begin
          cay_trie_node_t node = op.data[TrieWordWidth-1:0];
          node.valid[drop] = 1'b0;
          op.data = TrieSlotBits'(node);
        end
        queue_op(op);
      end
    end
    key_rate = 60;
    drain_slots();
    key_rate = 95;
    run(4000);
    $display("[%0d] restoring the shared image", cycle);
    for (int unsigned dir = 0; dir < 2; dir++) begin
      foreach (image_c[dir][i]) queue_op(image_c[dir][i]);
    end
    key_rate = 50;
    drain_slots();
    lpm_on   = 2'b11;
    key_rate = 90;
    run(500);

    // Retire copies the current root, an empty root misses without a fault
    $display("[%0d] retire and empty roots", cycle);
    key_rate = 0;
    run(Depth + 4);
    begin
      cay_trie_root_t empty = '0;
      for (int w = 0; w < TrieRootBits / 32; w++) empty[32*w+:32] = $urandom();
      empty.valid = 1'b0;
      queue_op(root_op(1, 1'b1, empty));
    end
    drain_slots();
    epoch_i = 1'b1;
    retire_request = 1'b1;
    tick();
    lpm_set[1][0].delete();
    lpm_set[1][1].delete();
    key_rate = 90;
    run(600);
    key_rate = 0;
    run(Depth + 4);
    queue_op(root_op(1, 1'b0, root_c[1]));
    drain_slots();
    epoch_i = 1'b0;
    retire_request = 1'b1;
    tick();
    lpm_set[1][0] = set_c[1];
    lpm_set[1][1] = set_c[1];
    key_rate = 90;
    run(600);

    // Reset with keys in flight, then keys from the first cycle after it
    $display("[%0d] reset under traffic", cycle);
    sample = $urandom_range(5, 30);
    run(sample);
    lpm_on = 2'b00;
    reset_pulse(3);
    key_rate = 100;
    run(200);
    for (int unsigned dir = 0; dir < 2; dir++) begin
      queue_op(root_op(dir, 1'b0, root_c[dir]));
      queue_op(root_op(dir, 1'b1, root_c[dir]));
    end
    key_rate = 80;
    drain_slots();
    lpm_on   = 2'b11;
    key_rate = 95;
    run(2000);
    key_rate = 0;
    run(Depth + 4);

    // Summary and coverage of the images and keys
    $display("[%0d] keys checked %0d (%0d against the prefix list), %0d walks unknown", cycle,
             keys_checked, lpm_checked, unknown_walks);
    $display("[%0d] labels %0d, faults %0d, reads %0d, path changes %0d", cycle, hits_seen,
             faults_seen, reads_checked, changes);
    $display(
        "[%0d] built %0d nodes, %0d leaves, %0d skip nodes, %0d stage jumps, %0d only children, %0d depth-15 nodes",
        cycle, nodes_built, leaves_built, skips_built, jumps_built, only_children_built,
        depth15_built);
    $display(
        "[%0d] matches of /0 %0d, of /128 %0d, by length mod 8: %0d %0d %0d %0d %0d %0d %0d %0d",
        cycle, zero_matches, host_matches, length_class[0], length_class[1], length_class[2],
        length_class[3], length_class[4], length_class[5], length_class[6], length_class[7]);
    $display(
        "[%0d] stage SRAM reads: %0d source and %0d destination walks, %0d slot accesses, %0d key passes with the SRAM off, %0d enable errors",
        cycle, walk_reads[0], walk_reads[1], slot_accesses, reads_off, stage_errors);
    if (unknown_walks != 0) fail("some keys reached entries the test never wrote");
    if (walk_reads[0] == 0 || walk_reads[1] == 0 || reads_off == 0 || slot_accesses == 0) begin
      fail("stage reads missed a case the test must cover");
    end
    if (leaves_built == 0 || skips_built == 0 || jumps_built == 0 || depth15_built == 0
        || only_children_built == 0) begin
      fail("images missed a structure the test must cover");
    end
    if (faults_seen == 0 || reads_checked == 0 || zero_matches == 0 || host_matches == 0) begin
      fail("keys missed a case the test must cover");
    end
    foreach (length_class[i]) begin
      if (length_class[i] == 0) fail($sformatf("no match of a length %0d mod 8", i));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  endtask

  initial main_sequence();

  // Stop a test that hangs. The test takes about 160,000 cycles.
  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 2_000_000;
    wait (cycle >= limit);
    $display("[%0d] ERROR: watchdog: test still running after %0d cycles", cycle, limit);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
