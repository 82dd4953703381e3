// Trie writes under keys

  // Chain targets besides the stages 1 to 15
  localparam int unsigned ChainLeaf = StageCount;
  localparam int unsigned ChainResultBase = StageCount + 1;
  localparam int unsigned ChainTargets = StageCount + 4;
  localparam int unsigned ChainRecord = 3;

  // Result and rule roles in each chain
  localparam int unsigned RoleSlash8 = 0;
  localparam int unsigned RoleHostX = 1;
  localparam int unsigned RoleHostY = 2;

  // Two host addresses per direction (0 destination, 1 source) under one /8
  logic [127:0] chain_x[2];
  logic [127:0] chain_y[2];
  int unsigned chain_word[2][2][StageCount];
  int unsigned chain_leaf_word[2][2];
  int unsigned chain_result[3];
  int unsigned chain_rule_index[2][3];
  cay_raw_rule chain_rule[2][3];
  int unsigned chain_dirs;

  // Keys on the written words, and slots with such a key on both sides
  cay_prefix_t trie_watch[2][$];
  bit trie_watch_on = 1'b0;
  bit trie_slot_open = 1'b0;
  longint unsigned trie_last_aimed = 0;
  longint unsigned trie_open_slot = 0;
  longint unsigned trie_slots = 0;
  longint unsigned trie_flanked = 0;

  function automatic bit trie_aimed(cay_key_t k);
    foreach (trie_watch[0][i]) if (prefix_covers(trie_watch[0][i], k.dst_addr)) return 1'b1;
    foreach (trie_watch[1][i]) if (prefix_covers(trie_watch[1][i], k.src_addr)) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin : trie_slot_watch
    if (rst_n && trie_watch_on) begin
      if (trie_slot_open && cycle == trie_open_slot + 1) begin
        if (key_valid && key_ready && trie_aimed(key)) trie_flanked++;
        trie_slot_open = 1'b0;
      end
      if (!key_ready) begin
        trie_slots++;
        trie_slot_open = trie_last_aimed + 1 == cycle;
        trie_open_slot = cycle;
      end
      if (key_valid && key_ready && trie_aimed(key)) trie_last_aimed = cycle;
    end
  end

  // Aim the source at some rules and watch their prefixes
  function automatic void trie_aim(int unsigned d, int unsigned roles[$]);
    source_rules.delete();
    trie_watch[0].delete();
    trie_watch[1].delete();
    foreach (roles[i]) begin
      cay_raw_rule r = chain_rule[d][roles[i]];
      source_rules.push_back(r);
      trie_watch[d].push_back((d == 0) ? r.dst : r.src);
    end
  endfunction

  // Place the chains, results and rules
  function automatic void chain_setup(output cay_rule_set set);
    set = empty_set(64'h7E7E_0000_0000_0001);
    chain_dirs = SrcTrieEn ? 2 : 1;
    chain_result[RoleSlash8] = TrieResults - 1;
    chain_result[RoleHostX] = TrieResults / 2 + 1;
    chain_result[RoleHostY] = 5;
    for (int unsigned d = 0; d < 2; d++) begin
      logic [127:0] host = random128();

      // Share bytes 0 to 13, split byte 14 over chunks 0 and 2
      host[127:120] = 8'h20;
      chain_x[d] = host;
      chain_y[d] = host;
      chain_x[d][15:8] = 8'($urandom_range(63));
      chain_y[d][15:8] = 8'($urandom_range(128, 191));
      chain_y[d][7:0] = 8'($urandom());

      // Use the top of each stage for chain A and the lower half for chain B
      for (int unsigned s = 1; s < StageCount; s++) begin
        chain_word[d][0][s] = TrieWords - 1 - s;
        chain_word[d][1][s] = (s * 29 + 7 * d) % (TrieWords / 2);
      end
      chain_leaf_word[d][0] = TrieWords / 2 + 3;
      chain_leaf_word[d][1] = TrieWords / 2 + 9;

      // Add rules on the /8 and both hosts, one VRF per direction
      chain_rule_index[d][RoleSlash8] = (d == 0) ? 10 : 30;
      chain_rule_index[d][RoleHostX] = (d == 0) ? 5 : 20;
      chain_rule_index[d][RoleHostY] = (d == 0) ? 6 : 21;
      for (int unsigned role = 0; role < 3; role++) begin
        cay_raw_rule r = vrf_rule(7 + d, 64'hC4A1_0000_0000_0000 | 64'(16 * d + role + 1));
        cay_prefix_t p;
        case (role)
          RoleSlash8: p = make_prefix({8'h20, 120'd0}, 8);
          RoleHostX: p = make_prefix(chain_x[d], 128);
          default: p = make_prefix(chain_y[d], 128);
        endcase
        if (d == 0) r.dst = p;
        else r.src = p;
        chain_rule[d][role] = r;
        if (d < chain_dirs) set.rules[chain_rule_index[d][role]] = r;
      end
    end
  endfunction

  function automatic cay_label_t chain_label(int unsigned role);
    case (role)
      RoleSlash8: return label_of(20'h80000, 1);
      RoleHostX: return label_of(20'hC0000, 2);
      default: return label_of(20'h80000, 2);
    endcase
  endfunction

  function automatic cay_table_e chain_trie_table(int unsigned d);
    return (d == 0) ? TableDstTrie : TableSrcTrie;
  endfunction

  function automatic cay_table_e chain_result_table(int unsigned d);
    return (d == 0) ? TableDstResult : TableSrcResult;
  endfunction

  function automatic cay_table_e chain_root_table(int unsigned d);
    return (d == 0) ? TableDstRoot : TableSrcRoot;
  endfunction

  // Rule image with the label of one direction
  function automatic logic [StagingBits-1:0] chain_rule_image(int unsigned d, int unsigned role);
    cay_label_t l = chain_label(role);
    logic [StagingBits-1:0] image;
    cay_rule_write_t w;
    if (d == 0) return rule_image(chain_rule[d][role], 1'b1, l.label, int'(l.len));
    image = rule_image(chain_rule[d][role], 1'b1);
    w = image[$bits(cay_rule_write_t)-1:0];
    w.label_care.src = ~(LabelWidth'(0)) << (LabelWidth - int'(l.len));
    w.label_value.src = l.label & w.label_care.src;
    return StagingBits'(w);
  endfunction

  // Node of chain c at stage s, with the path to either host removed
  function automatic logic [StagingBits-1:0] chain_node(int unsigned d, int unsigned c,
                                                        int unsigned s, bit drop_x, bit drop_y,
                                                        bit [1:0] valid);
    cay_trie_node_t node;
    bit [7:0] x_byte = addr_byte(chain_x[d], s);
    bit [7:0] y_byte = addr_byte(chain_y[d], s);
    node = '0;
    node.word_kind = WordNode;
    node.valid = valid;
    node.depth = StageIndexWidth'(s);
    if (s == StageCount - 1) begin
      if (!drop_x) begin
        node.internal[254+x_byte] = 1'b1;
        node.result_base[(254+x_byte)/64] = ResultIndexWidth'(chain_result[RoleHostX]);
      end
    end else if (s < StageCount - 2) begin
      if (!(drop_x && drop_y)) begin
        node.external[x_byte] = 1'b1;
        node.chunk[x_byte/64].stage = StageIndexWidth'(s + 1);
        node.chunk[x_byte/64].kind = ChildNode;
        node.chunk[x_byte/64].base = LeafIndexWidth'(chain_word[d][c][s+1]);
      end
    end else begin
      if (!drop_x) begin
        node.external[x_byte] = 1'b1;
        node.chunk[x_byte/64].stage = StageIndexWidth'(s + 1);
        node.chunk[x_byte/64].kind = ChildNode;
        node.chunk[x_byte/64].base = LeafIndexWidth'(chain_word[d][c][s+1]);
      end
      if (!drop_y) begin
        node.external[y_byte] = 1'b1;
        node.chunk[y_byte/64].stage = StageIndexWidth'(s + 1);
        node.chunk[y_byte/64].kind = ChildLeaf;
        node.chunk[y_byte/64].base = LeafIndexWidth'(4 * chain_leaf_word[d][c] + ChainRecord);
      end
    end
    return StagingBits'(node);
  endfunction

  // Leaf word holding host Y, spoiled so that it no longer matches
  function automatic logic [StagingBits-1:0] chain_leaf(int unsigned d, bit spoil,
                                                        bit [1:0] valid);
    cay_trie_leaf_word_t leaf;
    leaf = '0;
    leaf.word_kind = WordLeaf;
    leaf.record[ChainRecord].valid = valid;
    leaf.record[ChainRecord].length = PrefixLenWidth'(128);
    leaf.record[ChainRecord].result = ResultIndexWidth'(chain_result[RoleHostY]);
    leaf.record[ChainRecord].bits = chain_y[d][119:0] ^ LeafBitsWidth'(spoil);
    return StagingBits'(leaf);
  endfunction

  function automatic logic [StagingBits-1:0] chain_root(int unsigned d, int unsigned c,
                                                        bit cut);
    cay_trie_root_t root;
    root = '0;
    root.valid = 1'b1;
    root.node.internal[254+8'h20] = 1'b1;
    root.node.result_base[(254+8'h20)/64] = ResultIndexWidth'(chain_result[RoleSlash8]);
    if (!cut) begin
      root.node.external[8'h20] = 1'b1;
      root.node.chunk[0].stage = StageIndexWidth'(1);
      root.node.chunk[0].kind = ChildNode;
      root.node.chunk[0].base = LeafIndexWidth'(chain_word[d][c][1]);
    end
    return StagingBits'(root);
  endfunction

  // Result entry, cut to the /8 label (no label for the /8 itself)
  function automatic logic [StagingBits-1:0] chain_result_image(int unsigned role, bit cut);
    cay_label_t l = chain_label(role);
    if (cut) l = (role == RoleSlash8) ? label_of(20'h0, 0) : chain_label(RoleSlash8);
    return result_image(2'b11, l, l);
  endfunction

  // Push the write of one target, whole or cut
  function automatic void chain_target_write(ref cay_axi_write_t q[$], input int unsigned d,
                                             input int unsigned target, input bit cut);
    if (target < StageCount)
      push_write(q, chain_trie_table(d), trie_index(target, chain_word[d][0][target]),
                 chain_node(d, 0, target, cut, cut, 2'b11), TrieImageBits);
    else if (target == ChainLeaf)
      push_write(q, chain_trie_table(d), trie_index(StageCount - 1, chain_leaf_word[d][0]),
                 chain_leaf(d, cut, 2'b11), TrieImageBits);
    else
      push_write(q, chain_result_table(d), chain_result[target-ChainResultBase],
                 chain_result_image(target - ChainResultBase, cut), ResultImageBits);
  endfunction

  // Roles whose keys pass the target
  function automatic void chain_target_roles(int unsigned target, output int unsigned roles[$]);
    roles.delete();
    if (target < StageCount) roles.push_back(RoleHostX);
    if (target < StageCount - 1 || target == ChainLeaf) roles.push_back(RoleHostY);
    if (target >= ChainResultBase) roles.push_back(target - ChainResultBase);
  endfunction

  function automatic string chain_dir_name(int unsigned d);
    if (d == 0) return "destination";
    return "source";
  endfunction

  function automatic string chain_target_name(int unsigned d, int unsigned target);
    string dir = chain_dir_name(d);
    if (target < StageCount) return $sformatf("%s stage %0d node", dir, target);
    if (target == ChainLeaf) return $sformatf("%s leaf word", dir);
    return $sformatf("%s result %0d", dir, chain_result[target-ChainResultBase]);
  endfunction

  // Rule set as the cut target leaves it
  function automatic cay_rule_set chain_cut_set(cay_rule_set set, int unsigned d,
                                                int unsigned roles[$]);
    cay_rule_set cut = set.clone();
    foreach (roles[i]) cut.rules[chain_rule_index[d][roles[i]]] = null;
    return cut;
  endfunction

  // Load results, chain A, roots and rules, then FLIP
  task automatic chain_load(cay_rule_set set);
    cay_axi_write_t q[$];
    for (int unsigned d = 0; d < chain_dirs; d++) begin
      for (int unsigned role = 0; role < 3; role++)
        push_write(q, chain_result_table(d), chain_result[role], chain_result_image(role, 1'b0),
                   ResultImageBits);
      for (int unsigned s = 1; s < StageCount; s++)
        push_write(q, chain_trie_table(d), trie_index(s, chain_word[d][0][s]),
                   chain_node(d, 0, s, 1'b0, 1'b0, 2'b11), TrieImageBits);
      push_write(q, chain_trie_table(d), trie_index(StageCount - 1, chain_leaf_word[d][0]),
                 chain_leaf(d, 1'b0, 2'b11), TrieImageBits);
      push_write(q, chain_root_table(d), 0, chain_root(d, 0, 1'b0), RootImageBits);
      for (int unsigned role = 0; role < 3; role++) begin
        int unsigned index = chain_rule_index[d][role];
        push_write(q, TableAction, index, StagingBits'(chain_rule[d][role].action),
                   ActionImageBits);
        push_write(q, TableRule, index, chain_rule_image(d, role), RuleImageBits);
      end
    end
    push_write(q, TableDefaultAction, 0, StagingBits'(set.default_action), ActionImageBits);
    run_update(q, no_writes, set);
  endtask

  // Rewrite every chain word and result in place, with the change exact at its slot
  task automatic chain_cut_writes(int unsigned d, cay_rule_set set);
    cay_axi_write_t q[$];
    int unsigned roles[$];
    int unsigned flanked = 0;
    int unsigned writes = 0;

    note($sformatf("%s chain: in-place rewrites exact at their slots", chain_dir_name(d)));
    for (int unsigned target = 1; target < ChainTargets; target++) begin
      chain_target_roles(target, roles);
      trie_aim(d, roles);
      for (int unsigned step = 0; step < 2; step++) begin
        bit cut = (step == 0);
        longint unsigned flanked_before;
        cay_rule_set changed = cut ? chain_cut_set(set, d, roles) : set;

        // Vary the gaps, keeping every other write under back-to-back keys
        source_gap_percent = ((target + step) % 2 == 0) ? 0 : 15 * ((target % 3) + 1);
        wait_cycles($urandom_range(4, 30));

        // Write with the scoreboard switched at the slot
        flanked_before = trie_flanked;
        slot_swap_set[0] = changed;
        slot_swap_set[1] = changed;
        slot_swap_pending = 1'b1;
        arm_slot_on_cmd = 1'b1;
        q.delete();
        chain_target_write(q, d, target, cut);
        stream(q);
        wait_engine_idle();
        arm_slot_on_cmd = 1'b0;
        check(!slot_swap_pending, $sformatf("no slot seen for the %s write",
                                            chain_target_name(d, target)));
        writes++;
        if (trie_flanked > flanked_before) flanked++;
        else if (source_gap_percent == 0)
          fail($sformatf("slot of the %s write in cycle %0d without aimed keys on both sides",
                         chain_target_name(d, target), slot_cycle));
      end
    end
    note($sformatf("%0d in-place writes, %0d with aimed keys just before and after the slot",
                   writes, flanked));
  endtask

  // Write the next-epoch root under keys, then FLIP to it
  task automatic chain_root_writes(int unsigned d, cay_rule_set set);
    cay_axi_write_t q[$];
    cay_rule_set cut_set;
    int unsigned roles[$];
    int unsigned flanked = 0;
    longint unsigned flanked_before;

    note($sformatf("%s root: next-epoch writes and FLIPs", chain_dir_name(d)));
    chain_target_roles(1, roles);
    trie_aim(d, roles);
    cut_set = chain_cut_set(set, d, roles);
    for (int unsigned round = 0; round < 4; round++) begin
      bit cut = (round % 2 == 0);
      source_gap_percent = (round < 2) ? 0 : 30;
      wait_cycles($urandom_range(4, 30));

      // Find the root's slot, with no change for keys of the current epoch
      flanked_before = trie_flanked;
      arm_slot_on_cmd = 1'b1;
      q.delete();
      push_write(q, chain_root_table(d), 0, chain_root(d, 0, cut), RootImageBits);
      stream(q);
      wait_engine_idle();
      arm_slot_on_cmd = 1'b0;
      if (trie_flanked > flanked_before) flanked++;
      else if (source_gap_percent == 0)
        fail($sformatf("root slot in cycle %0d without aimed keys on both sides", slot_cycle));
      wait_cycles($urandom_range(50, 120));

      // Flip to the written root
      run_update(no_writes, no_writes, cut ? cut_set : set);
    end
    note($sformatf("4 root writes and FLIPs, %0d root slots with aimed keys on both sides",
                   flanked));
  endtask

  // Push the writes of a make-before-break switch from chain "from" to chain "to"
  function automatic void chain_switch_writes(ref cay_axi_write_t ahead[$],
                                              ref cay_axi_write_t behind[$], input int unsigned d,
                                              input int unsigned from, input int unsigned to,
                                              input bit current);
    bit [1:0] next_only = 2'b01 << !current;
    bit [1:0] current_only = 2'b01 << current;
    bit drop_to = (to == 1);
    bit drop_from = (from == 1);
    int unsigned last_to = drop_to ? StageCount - 2 : StageCount - 1;
    int unsigned last_from = drop_from ? StageCount - 2 : StageCount - 1;
    cay_table_e table_id = chain_trie_table(d);

    // Write the new chain in the next epoch only
    for (int unsigned s = 1; s <= last_to; s++)
      push_write(ahead, table_id, trie_index(s, chain_word[d][to][s]),
                 chain_node(d, to, s, drop_to, 1'b0, next_only), TrieImageBits);
    push_write(ahead, table_id, trie_index(StageCount - 1, chain_leaf_word[d][to]),
               chain_leaf(d, 1'b0, next_only), TrieImageBits);

    // Keep the old chain for the current epoch only
    for (int unsigned s = 1; s <= last_from; s++)
      push_write(ahead, table_id, trie_index(s, chain_word[d][from][s]),
                 chain_node(d, from, s, drop_from, 1'b0, current_only), TrieImageBits);
    push_write(ahead, table_id, trie_index(StageCount - 1, chain_leaf_word[d][from]),
               chain_leaf(d, 1'b0, current_only), TrieImageBits);
    push_write(ahead, chain_root_table(d), 0, chain_root(d, to, 1'b0), RootImageBits);

    // Retire both chains behind the FLIP
    for (int unsigned s = 1; s <= last_to; s++)
      push_write(behind, table_id, trie_index(s, chain_word[d][to][s]),
                 chain_node(d, to, s, drop_to, 1'b0, 2'b11), TrieImageBits);
    push_write(behind, table_id, trie_index(StageCount - 1, chain_leaf_word[d][to]),
               chain_leaf(d, 1'b0, 2'b11), TrieImageBits);
    for (int unsigned s = 1; s <= last_from; s++)
      push_write(behind, table_id, trie_index(s, chain_word[d][from][s]),
                 chain_node(d, from, s, drop_from, 1'b0, 2'b00), TrieImageBits);
    push_write(behind, table_id, trie_index(StageCount - 1, chain_leaf_word[d][from]),
               chain_leaf(d, 1'b0, 2'b00), TrieImageBits);
  endfunction

  // Delete host X through chain B, then add it back through chain A
  task automatic chain_switch(cay_rule_set set);
    cay_axi_write_t ahead[$];
    cay_axi_write_t behind[$];
    cay_rule_set without_x = set.clone();
    longint unsigned slots_before;
    longint unsigned flanked_before;

    source_rules.delete();
    trie_watch[0].delete();
    trie_watch[1].delete();
    for (int unsigned d = 0; d < chain_dirs; d++) begin
      without_x.rules[chain_rule_index[d][RoleHostX]] = null;
      for (int unsigned role = RoleHostX; role <= RoleHostY; role++) begin
        cay_raw_rule r = chain_rule[d][role];
        source_rules.push_back(r);
        trie_watch[d].push_back((d == 0) ? r.dst : r.src);
      end
    end
    source_gap_percent = 0;

    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned from = round;
      int unsigned to = 1 - round;
      note($sformatf("make-before-break switch from chain %s to chain %s under keys",
                     (from == 0) ? "A" : "B", (to == 0) ? "A" : "B"));
      ahead.delete();
      behind.delete();
      for (int unsigned d = 0; d < chain_dirs; d++)
        chain_switch_writes(ahead, behind, d, from, to, sb_epoch);
      slots_before = trie_slots;
      flanked_before = trie_flanked;
      run_update(ahead, behind, (to == 1) ? without_x : set);
      wait_cycles(100);
      note($sformatf("%0d slots before and after the FLIP, %0d with aimed keys on both sides",
                     trie_slots - slots_before, trie_flanked - flanked_before));
      check(trie_slots - slots_before == count_slots(ahead) + count_slots(behind),
            $sformatf("%0d key slots for %0d writes", trie_slots - slots_before,
                      count_slots(ahead) + count_slots(behind)));
      check(trie_flanked - flanked_before == trie_slots - slots_before,
            "a switch slot without aimed keys on both sides");
      expect_status(0, "after the switch");
    end
  endtask

  task automatic test_trie_slot_adjacent();
    cay_rule_set set;
    int unsigned roles[$];

    wait_ready();
    chain_setup(set);
    chain_load(set);
    expect_status(0, "after the load");

    // Start keys on the chains with the sink always ready
    source_outside_percent = 0;
    source_random_percent = 0;
    sink_ready_percent = 100;
    chain_target_roles(1, roles);
    trie_aim(0, roles);
    trie_watch_on = 1'b1;
    source_on = 1'b1;
    wait_cycles(200);

    for (int unsigned d = 0; d < chain_dirs; d++) chain_cut_writes(d, set);
    expect_status(0, "after the in-place writes");
    for (int unsigned d = 0; d < chain_dirs; d++) chain_root_writes(d, set);
    expect_status(0, "after the root writes");
    chain_switch(set);

    // Drain and report
    stop_source();
    wait_results();
    trie_watch_on = 1'b0;
    for (int unsigned d = 0; d < chain_dirs; d++)
      for (int unsigned role = 0; role < 3; role++)
        check(rule_hits[chain_rule_index[d][role]] > 0,
              $sformatf("rule %0d never hit", chain_rule_index[d][role]));
    note($sformatf("%0d slots seen, %0d with aimed keys on both sides", trie_slots, trie_flanked));
    source_outside_percent = 15;
    source_random_percent = 5;
    source_gap_percent = 0;
  endtask

  task automatic run_trie_slot_test(string name);
    case (name)
      "trie_slot_adjacent": test_trie_slot_adjacent();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
