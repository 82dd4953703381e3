// Table image model and software walk

class cay_image_model;
  bit src_trie_en;
  bit port_range_en;
  bit counters_en;

  logic [cay_acl_pkg::StagingBits-1:0] staging;
  bit epoch;
  int unsigned errors;
  int unsigned commands;
  int unsigned counter_clears;
  int unsigned reads;
  int unsigned flips;
  string last_error;

  // Entries that a WRITE reached, by table and index
  bit written[int];

  // Flop tables per epoch
  cay_acl_pkg::cay_class_entry_t class_entry[2][cay_acl_pkg::ClassCount];
  logic [cay_acl_pkg::BankCount-1:0] default_mask[2];
  cay_acl_pkg::cay_range_t range[2][2][cay_acl_pkg::RangeCount];
  logic [63:0] default_action[2];
  cay_acl_pkg::cay_trie_root_t root[2][2];

  // Per-epoch valid tables
  logic [1023:0] trie_word[2][int];
  cay_acl_pkg::cay_trie_result_t trie_result[2][int];
  cay_acl_pkg::cay_rule_fields_t rule_value[cay_acl_pkg::RuleCount];
  cay_acl_pkg::cay_rule_fields_t rule_care[cay_acl_pkg::RuleCount];
  cay_acl_pkg::cay_label_pair_t rule_label_value[cay_acl_pkg::RuleCount][2];
  cay_acl_pkg::cay_label_pair_t rule_label_care[cay_acl_pkg::RuleCount][2];
  bit rule_valid[cay_acl_pkg::RuleCount][2];
  logic [63:0] action[cay_acl_pkg::RuleCount];

  // Last walk diagnostics
  bit walk_fault;
  string walk_note;

  function new(bit src_trie_en, bit port_range_en, bit counters_en);
    this.src_trie_en = src_trie_en;
    this.port_range_en = port_range_en;
    this.counters_en = counters_en;
    reset();
  endfunction

  // Reset values
  function void reset();
    staging = '0;
    epoch = 1'b0;
    errors = 0;
    commands = 0;
    counter_clears = 0;
    reads = 0;
    flips = 0;
    written.delete();
    for (int e = 0; e < 2; e++) begin
      foreach (class_entry[e][i]) class_entry[e][i] = '0;
      default_mask[e] = '1;
      for (int f = 0; f < 2; f++) foreach (range[e][f][i]) range[e][f][i] = '0;
      default_action[e] = '0;
      root[0][e] = '0;
      root[1][e] = '0;
      trie_word[e].delete();
      trie_result[e].delete();
    end
    for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
      rule_valid[i][0] = 1'b0;
      rule_valid[i][1] = 1'b0;
    end
  endfunction

  function int entry_key(cay_acl_pkg::cay_table_e t, int unsigned index);
    return (int'(t) << 16) | int'(index & 16'hFFFF);
  endfunction

  function bit was_written(cay_acl_pkg::cay_table_e t, int unsigned index);
    return written.exists(entry_key(t, index));
  endfunction

  function void error(string text);
    errors++;
    last_error = text;
    $display("image model: %s", text);
  endfunction

  function bit table_present(cay_acl_pkg::cay_table_e t);
    case (t)
      cay_acl_pkg::TableSrcRoot, cay_acl_pkg::TableSrcTrie, cay_acl_pkg::TableSrcResult:
      return src_trie_en;
      cay_acl_pkg::TableSrcRange, cay_acl_pkg::TableDstRange: return port_range_en;
      cay_acl_pkg::TableCounter: return counters_en;
      default: return 1'b1;
    endcase
  endfunction

  function void apply(cay_axi_write_t w);
    if (w.addr >= RegDataBase && w.addr < RegDataBase + 12'd132) begin
      staging[32*((w.addr-RegDataBase)/4)+:32] = w.data;
    end else if (w.addr == RegCmd) begin
      command(w.data);
    end else begin
      error($sformatf("write to %03h is not a command", w.addr));
    end
  endfunction

  function void apply_all(cay_axi_write_t q[$]);
    foreach (q[i]) apply(q[i]);
  endfunction

  function void command(logic [31:0] data);
    cay_acl_pkg::cay_cmd_reg_t c = data;
    cay_acl_pkg::cay_table_e t = cay_acl_pkg::cay_table_e'(c.table_id);
    bit next = !epoch;
    int unsigned index = c.index;
    commands++;

    if (c.opcode == cay_acl_pkg::OpFlip) begin
      flips++;
      flip();
      return;
    end
    if (c.opcode != cay_acl_pkg::OpWrite && c.opcode != cay_acl_pkg::OpRead) begin
      error($sformatf("invalid opcode %0d", c.opcode));
      return;
    end
    if (c.table_id > 14 || !table_present(t)) begin
      error($sformatf("table %0d absent", c.table_id));
      return;
    end
    if (c.opcode == cay_acl_pkg::OpRead) begin
      reads++;
      if (t == cay_acl_pkg::TableRule) error("READ of RULE");
      if (c.clear && t != cay_acl_pkg::TableCounter) error("clear on a READ other than COUNTER");
      if (t == cay_acl_pkg::TableCounter && c.clear) counter_clears++;
      return;
    end
    if (c.clear) error("clear on a WRITE");
    written[entry_key(t, index)] = 1'b1;

    case (t)
      cay_acl_pkg::TableClass: begin
        if (index >= 16) error("CLASS index");
        else class_entry[next][index] = staging[52:0];
      end
      cay_acl_pkg::TableDefaultMask: default_mask[next] = staging[15:0];
      cay_acl_pkg::TableSrcRange, cay_acl_pkg::TableDstRange: begin
        if (index >= 8) error("RANGE index");
        else range[next][t==cay_acl_pkg::TableDstRange][index] = staging[31:0];
      end
      cay_acl_pkg::TableDefaultAction: default_action[next] = staging[63:0];
      cay_acl_pkg::TableSrcRoot, cay_acl_pkg::TableDstRoot:
      root[t==cay_acl_pkg::TableDstRoot][next] = staging[1039:0];
      cay_acl_pkg::TableSrcTrie, cay_acl_pkg::TableDstTrie: begin
        int unsigned stage = (index >> 10) & 15;
        int dir = (t == cay_acl_pkg::TableDstTrie);
        if (index >= 16384 || stage == 0) error($sformatf("trie index %0d", index));
        else begin
          if (trie_word[dir].exists(int'(index))) check_word(dir, index, staging[1023:0]);
          trie_word[dir][int'(index)] = staging[1023:0];
        end
      end
      cay_acl_pkg::TableSrcResult, cay_acl_pkg::TableDstResult: begin
        int dir = (t == cay_acl_pkg::TableDstResult);
        cay_acl_pkg::cay_trie_result_t n = staging[51:0];
        if (index >= cay_acl_pkg::ResultEntries) error("result index");
        else begin
          if (trie_result[dir].exists(int'(index))) begin
            cay_acl_pkg::cay_trie_result_t o = trie_result[dir][int'(index)];
            if (o.valid[epoch] && (!n.valid[epoch] || n.half[epoch] != o.half[epoch]))
              error($sformatf("result %0d:%0d changed while valid in the current epoch", dir, index));
          end
          trie_result[dir][int'(index)] = n;
        end
      end
      cay_acl_pkg::TableRule: begin
        cay_acl_pkg::cay_rule_write_t r = staging[cay_acl_pkg::RuleWriteBits-1:0];
        if (index >= cay_acl_pkg::RuleCount) error("RULE index");
        else begin
          if (rule_valid[index][epoch] && (r.value != rule_value[index] || r.care != rule_care[index]))
            error($sformatf("rule %0d fields changed while valid in the current epoch", index));
          rule_value[index] = r.value;
          rule_care[index] = r.care;
          rule_label_value[index][next] = r.label_value;
          rule_label_care[index][next] = r.label_care;
          rule_valid[index][next] = r.valid;
        end
      end
      cay_acl_pkg::TableRuleValid: begin
        if (index >= cay_acl_pkg::RuleCount) error("RULE_VALID index");
        else rule_valid[index][next] = staging[0];
      end
      cay_acl_pkg::TableAction: begin
        if (index >= cay_acl_pkg::RuleCount) error("ACTION index");
        else begin
          if (rule_valid[index][epoch] && action[index] != staging[63:0])
            error($sformatf("action %0d changed while its rule is valid", index));
          action[index] = staging[63:0];
        end
      end
      default: error($sformatf("WRITE of table %0d", c.table_id));
    endcase
  endfunction

  // Check a word rewrite
  function void check_word(int dir, int unsigned index, logic [1023:0] n);
    logic [1023:0] o = trie_word[dir][int'(index)];
    if (o[1023] == cay_acl_pkg::WordNode) begin
      if (o[1018+epoch]) begin
        logic [1023:0] mask = '1;
        mask[1018+!epoch] = 1'b0;
        if (((o ^ n) & mask) != '0)
          error($sformatf("trie word %0d:%0d changed while valid in the current epoch", dir, index));
      end
    end else begin
      for (int r = 0; r < 4; r++) begin
        if (o[144*r+142+epoch]) begin
          logic [143:0] mask = '1;
          mask[142+!epoch] = 1'b0;
          if (n[1023] != o[1023] || ((o[144*r+:144] ^ n[144*r+:144]) & mask) != '0)
            error($sformatf("leaf record %0d:%0d.%0d changed while valid in the current epoch",
                            dir, index, r));
        end
      end
    end
  endfunction

  // Flip and retire copy
  function void flip();
    bit now;
    epoch = !epoch;
    now = epoch;
    class_entry[!now] = class_entry[now];
    default_mask[!now] = default_mask[now];
    range[!now] = range[now];
    default_action[!now] = default_action[now];
    for (int d = 0; d < 2; d++) root[d][!now] = root[d][now];
    for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
      rule_valid[i][!now] = rule_valid[i][now];
      rule_label_value[i][!now] = rule_label_value[i][now];
      rule_label_care[i][!now] = rule_label_care[i][now];
    end
  endfunction

  // Walk one trie
  function cay_acl_pkg::cay_label_t walk(int dir, logic [127:0] addr, bit e);
    cay_acl_pkg::cay_label_t none = '0;
    cay_acl_pkg::cay_trie_root_t r = root[dir][e];
    cay_acl_pkg::cay_trie_node_t node;
    int best = -1;
    int unsigned stage = 0;

    walk_fault = 1'b0;
    walk_note = "";
    if (!r.valid) return none;
    if (r.zero_valid) best = r.zero_result;
    node = r.node;

    forever begin
      int unsigned d = node.depth;
      logic [7:0] b;
      int m = -1;
      bit skipped_ok = 1'b1;

      // Compare the skipped bytes
      for (int i = 0; i < int'(node.skip); i++) begin
        if (addr_byte(addr, d - 1 - i) != node.skip_bytes[8*i+:8]) skipped_ok = 1'b0;
      end
      if (!skipped_ok) break;

      // Longest internal match
      b = addr_byte(addr, d);
      for (int j = 1; j <= 8; j++) begin
        int i = (1 << j) - 2 + (int'(b) >> (8 - j));
        if (node.internal[i]) m = i;
      end
      if (m >= 0) begin
        int k = m / 64;
        int rank = 0;
        for (int i = 64 * k; i < m; i++) if (node.internal[i]) rank++;
        best = int'(node.result_base[k]) + rank;
      end

      // Follow the child
      if (d == 15 || !node.external[b]) break;
      begin
        int c = int'(b) / 64;
        cay_acl_pkg::cay_chunk_t ch = node.chunk[c];
        int rank = 0;
        int index;
        logic [1023:0] w;
        for (int i = 64 * c; i < int'(b); i++) if (node.external[i]) rank++;
        index = int'(ch.base) + rank;
        if (ch.stage <= stage) begin
          walk_fault = 1'b1;
          walk_note = $sformatf("child stage %0d not after stage %0d", ch.stage, stage);
          break;
        end
        stage = ch.stage;
        if (ch.kind == cay_acl_pkg::ChildNode) begin
          int key = int'(stage * 1024) + index;
          if (index >= 1024 || !trie_word[dir].exists(key)) begin
            walk_fault = 1'b1;
            walk_note = $sformatf("node %0d:%0d never written", stage, index);
            break;
          end
          w = trie_word[dir][key];
          node = w;
          if (node.word_kind != cay_acl_pkg::WordNode || !node.valid[e]) begin
            walk_fault = 1'b1;
            walk_note = $sformatf("node %0d:%0d kind %0d valid %b", stage, index,
                                  node.word_kind, node.valid);
            break;
          end
        end else begin
          int key = int'(stage * 1024) + index / 4;
          cay_acl_pkg::cay_leaf_record_t rec;
          if (index >= 4096 || !trie_word[dir].exists(key)) begin
            walk_fault = 1'b1;
            walk_note = $sformatf("leaf %0d:%0d never written", stage, index);
            break;
          end
          w = trie_word[dir][key];
          rec = w[144*(index%4)+:144];
          if (w[1023] != cay_acl_pkg::WordLeaf || !rec.valid[e]) begin
            walk_fault = 1'b1;
            walk_note = $sformatf("leaf %0d:%0d kind %0d valid %b", stage, index, w[1023],
                                  rec.valid);
            break;
          end
          if (((addr[119:0] ^ rec.bits) & prefix_mask(rec.length)) == '0) best = int'(rec.result);
          break;
        end
      end
    end

    // Read the result entry
    if (best < 0) return none;
    if (!trie_result[dir].exists(best) || !trie_result[dir][best].valid[e]) begin
      walk_fault = 1'b1;
      walk_note = $sformatf("result %0d not valid", best);
      return none;
    end
    return trie_result[dir][best].half[e];
  endfunction

  function automatic logic [19:0] label_cover(int unsigned len);
    if (len == 0) return '0;
    return ~20'd0 << (20 - len);
  endfunction

  function bit label_match(logic [19:0] value, logic [19:0] care, cay_acl_pkg::cay_label_t key);
    if ((care & ~label_cover(key.len)) != '0) return 1'b0;
    return ((key.label ^ value) & care) == '0;
  endfunction

  // Classify from the images
  function cay_acl_pkg::cay_result_t classify(cay_acl_pkg::cay_key_t key, bit e,
                                               output int unsigned banks, output bit fault);
    cay_acl_pkg::cay_result_t r;
    cay_acl_pkg::cay_label_t src;
    cay_acl_pkg::cay_label_t dst;
    cay_acl_pkg::cay_rule_fields_t f;
    logic [cay_acl_pkg::BankCount-1:0] mask;
    bit found = 1'b0;

    fault = 1'b0;
    src = '0;
    if (src_trie_en) begin
      src = walk(0, key.src_addr, e);
      fault |= walk_fault;
    end
    dst = walk(1, key.dst_addr, e);
    fault |= walk_fault;

    f.src_port = key.src_port;
    f.dst_port = key.dst_port;
    f.src_range = '0;
    f.dst_range = '0;
    if (port_range_en) begin
      for (int i = 0; i < 8; i++) begin
        f.src_range[i] = range[e][0][i].lo <= key.src_port && key.src_port <= range[e][0][i].hi;
        f.dst_range[i] = range[e][1][i].lo <= key.dst_port && key.dst_port <= range[e][1][i].hi;
      end
    end
    f.next_hdr = key.next_hdr;
    f.tcp_flags = key.tcp_flags;
    f.dscp = key.dscp;
    f.vrf = key.vrf;

    // Class lookup
    mask = default_mask[e];
    for (int i = 0; i < int'(cay_acl_pkg::ClassCount); i++) begin
      cay_acl_pkg::cay_class_entry_t c = class_entry[e][i];
      if (c.valid && ((key.vrf ^ c.vrf_value) & c.vrf_care) == '0 &&
          ((key.next_hdr ^ c.next_hdr_value) & c.next_hdr_care) == '0) begin
        mask = c.bank_mask;
        break;
      end
    end
    banks = $countones(mask);

    r.tag = key.tag;
    r.epoch = e;
    r.hit = 1'b0;
    r.rule = '0;
    r.action = default_action[e];
    for (int i = 0; i < int'(cay_acl_pkg::RuleCount) && !found; i++) begin
      if (!mask[i/128] || !rule_valid[i][e]) continue;
      if (((f ^ rule_value[i]) & rule_care[i]) != '0) continue;
      if (!label_match(rule_label_value[i][e].src, rule_label_care[i][e].src, src)) continue;
      if (!label_match(rule_label_value[i][e].dst, rule_label_care[i][e].dst, dst)) continue;
      found = 1'b1;
      r.hit = 1'b1;
      r.rule = cay_acl_pkg::RuleIndexWidth'(i);
      r.action = action[i];
    end
    return r;
  endfunction
endclass
