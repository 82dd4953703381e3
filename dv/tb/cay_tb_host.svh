// Host model

class cay_host;
  bit src_trie_en;
  bit port_range_en;
  bit counters_en;
  int scheme;
  cay_rule_set current_set;
  cay_rule_set next_set;
  bit current_epoch;

  // Last rejection
  bit last_ok;
  string last_reason;

  // Per direction, 0 source and 1 destination
  cay_label_encoder cur_encoder[2];
  cay_label_encoder next_encoder[2];
  cay_trie_image cur_image[2];
  cay_trie_image next_image[2];
  bit image_replaced[2];
  bit image_delta[2];
  cay_trie_builder builder;

  // Words per stage that a full load leaves free
  int unsigned stage_reserve = 256;

  // Subtrees to encode again at the next update, and their scheme
  cay_prefix_t relabel_roots[2][$];
  int relabel_scheme;

  // Figures of the last staged update
  int unsigned trie_words_written;
  int unsigned trie_words_freed;
  int unsigned results_written;
  int unsigned labels_changed;

  // Host copy of the flop tables
  cay_acl_pkg::cay_range_t cur_range[2][cay_acl_pkg::RangeCount];
  cay_acl_pkg::cay_range_t next_range[2][cay_acl_pkg::RangeCount];
  int cur_rule_slot[2][cay_acl_pkg::RuleCount];
  int next_rule_slot[2][cay_acl_pkg::RuleCount];
  cay_acl_pkg::cay_class_entry_t cur_class[cay_acl_pkg::ClassCount];
  cay_acl_pkg::cay_class_entry_t next_class[cay_acl_pkg::ClassCount];
  logic [cay_acl_pkg::BankCount-1:0] cur_default_mask;
  logic [cay_acl_pkg::BankCount-1:0] next_default_mask;

  // Staged update writes
  cay_axi_write_t before_flip[$];
  cay_axi_write_t after_flip[$];
  int unsigned table_writes_before;
  int unsigned table_writes_after;

  function new(bit src_trie_en, bit port_range_en, bit counters_en);
    cay_prefix_t none[$];
    this.src_trie_en = src_trie_en;
    this.port_range_en = port_range_en;
    this.counters_en = counters_en;
    scheme = SchemeAdaptive;
    current_set = new();
    next_set = null;
    current_epoch = 1'b0;
    builder = new();
    for (int d = 0; d < 2; d++) begin
      cur_encoder[d] = new();
      void'(cur_encoder[d].encode(none, scheme, last_reason));
      cur_image[d] = null;
      next_image[d] = null;
      for (int i = 0; i < int'(cay_acl_pkg::RangeCount); i++) cur_range[d][i] = '0;
      for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) cur_rule_slot[d][i] = -1;
    end
    foreach (cur_class[i]) cur_class[i] = '0;
    cur_default_mask = '1;
    last_ok = 1'b1;
    last_reason = "";
  endfunction

  // Match a port range ternarily
  function automatic bit port_ternary(bit [15:0] lo, bit [15:0] hi, output bit [15:0] value,
                                      output bit [15:0] care);
    int unsigned size;
    value = '0;
    care = '0;
    if (lo > hi) return 1'b0;
    size = int'(hi) - int'(lo) + 1;
    if ((size & (size - 1)) != 0) return 1'b0;
    if ((int'(lo) & (size - 1)) != 0) return 1'b0;
    care = 16'(~(size - 1));
    value = lo & care;
    return 1'b1;
  endfunction

  function automatic string field_name(int f);
    if (f != 0) return "destination";
    return "source";
  endfunction

  function void port_bounds(cay_raw_rule r, int field, output bit [15:0] lo, output bit [15:0] hi);
    lo = (field == 0) ? r.sport_lo : r.dport_lo;
    hi = (field == 0) ? r.sport_hi : r.dport_hi;
  endfunction

  function automatic logic [19:0] label_care(int unsigned len);
    if (len == 0) return '0;
    return ~20'd0 << (20 - len);
  endfunction

  // Build a rule image
  function cay_acl_pkg::cay_rule_write_t rule_image(cay_raw_rule r, cay_label_encoder enc[2],
                                                     int slot_src, int slot_dst);
    cay_acl_pkg::cay_rule_write_t w;
    cay_acl_pkg::cay_label_t l;
    bit [15:0] value;
    bit [15:0] care;
    w = '0;
    w.valid = 1'b1;

    // Label fields
    if (r.src.len != 0) begin
      l = enc[0].lookup(r.src);
      w.label_value.src = l.label;
      w.label_care.src = label_care(l.len);
    end
    if (r.dst.len != 0) begin
      l = enc[1].lookup(r.dst);
      w.label_value.dst = l.label;
      w.label_care.dst = label_care(l.len);
    end

    // Port fields
    if (slot_src >= 0) begin
      w.value.src_range[slot_src] = 1'b1;
      w.care.src_range[slot_src] = 1'b1;
    end else begin
      void'(port_ternary(r.sport_lo, r.sport_hi, value, care));
      w.value.src_port = value;
      w.care.src_port = care;
    end
    if (slot_dst >= 0) begin
      w.value.dst_range[slot_dst] = 1'b1;
      w.care.dst_range[slot_dst] = 1'b1;
    end else begin
      void'(port_ternary(r.dport_lo, r.dport_hi, value, care));
      w.value.dst_port = value;
      w.care.dst_port = care;
    end

    w.value.next_hdr = r.next_hdr_value & r.next_hdr_mask;
    w.care.next_hdr = r.next_hdr_mask;
    w.value.tcp_flags = r.tcp_flags_value & r.tcp_flags_mask;
    w.care.tcp_flags = r.tcp_flags_mask;
    w.value.dscp = r.dscp_value & r.dscp_mask;
    w.care.dscp = r.dscp_mask;
    w.value.vrf = r.vrf_value & r.vrf_mask;
    w.care.vrf = r.vrf_mask;
    return w;
  endfunction

  function bit retained(cay_rule_set next, int i);
    return current_set.has(i) && next.has(i);
  endfunction

  // Allocate port range slots
  function bit allocate_ranges(cay_rule_set next, output string reason);
    bit used[2][cay_acl_pkg::RangeCount];
    reason = "";
    for (int f = 0; f < 2; f++) begin
      for (int k = 0; k < int'(cay_acl_pkg::RangeCount); k++) begin
        used[f][k] = 1'b0;
        next_range[f][k] = cur_range[f][k];
      end
      for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
        next_rule_slot[f][i] = -1;
        if (retained(next, i) && cur_rule_slot[f][i] >= 0) begin
          next_rule_slot[f][i] = cur_rule_slot[f][i];
          used[f][cur_rule_slot[f][i]] = 1'b1;
        end
      end
      for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
        bit [15:0] lo;
        bit [15:0] hi;
        bit [15:0] value;
        bit [15:0] care;
        int slot = -1;
        if (!next.has(i) || next_rule_slot[f][i] >= 0) continue;
        port_bounds(next.rules[i], f, lo, hi);
        if (port_ternary(lo, hi, value, care)) continue;
        if (!port_range_en) begin
          reason = $sformatf("rule %0d: %s port range %0d-%0d is not one ternary pattern",
                             i, field_name(f), lo, hi);
          return 1'b0;
        end
        for (int k = 0; k < int'(cay_acl_pkg::RangeCount); k++) begin
          if (used[f][k] && next_range[f][k].lo == lo && next_range[f][k].hi == hi) begin
            slot = k;
            break;
          end
        end
        if (slot < 0) begin
          for (int k = 0; k < int'(cay_acl_pkg::RangeCount); k++) begin
            if (!used[f][k]) begin
              slot = k;
              used[f][k] = 1'b1;
              next_range[f][k].lo = lo;
              next_range[f][k].hi = hi;
              break;
            end
          end
        end
        if (slot < 0) begin
          reason = $sformatf("rule %0d: more than %0d distinct %s port ranges", i,
                             cay_acl_pkg::RangeCount, field_name(f));
          return 1'b0;
        end
        next_rule_slot[f][i] = slot;
      end
    end
    return 1'b1;
  endfunction

  // Class entries and bank masks
  function void build_classes(cay_rule_set next);
    logic [35:0] pattern[$];
    int unsigned votes[logic [35:0]];
    logic [35:0] chosen[$];

    foreach (next_class[i]) next_class[i] = '0;
    next_default_mask = '0;
    for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
      cay_raw_rule r;
      logic [35:0] p;
      if (!next.has(i)) continue;
      r = next.rules[i];
      p = {r.next_hdr_mask, r.next_hdr_value & r.next_hdr_mask, r.vrf_mask, r.vrf_value & r.vrf_mask};
      if (r.next_hdr_mask == 0 && r.vrf_mask == 0) continue;
      if (!votes.exists(p)) begin
        votes[p] = 0;
        pattern.push_back(p);
      end
      votes[p]++;
    end

    // Keep the busiest patterns
    while (chosen.size() < cay_acl_pkg::ClassCount && pattern.size() != 0) begin
      int top = 0;
      foreach (pattern[k]) if (votes[pattern[k]] > votes[pattern[top]]) top = k;
      chosen.push_back(pattern[top]);
      pattern.delete(top);
    end

    foreach (chosen[k]) begin
      cay_acl_pkg::cay_class_entry_t c;
      c = '0;
      c.valid = 1'b1;
      {c.next_hdr_care, c.next_hdr_value, c.vrf_care, c.vrf_value} = chosen[k];
      for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
        cay_raw_rule r;
        if (!next.has(i)) continue;
        r = next.rules[i];
        if (((r.vrf_value ^ c.vrf_value) & r.vrf_mask & c.vrf_care) != 0) continue;
        if (((r.next_hdr_value ^ c.next_hdr_value) & r.next_hdr_mask & c.next_hdr_care) != 0)
          continue;
        c.bank_mask[i/128] = 1'b1;
      end
      next_class[k] = c;
    end

    // Default mask for uncovered rules
    for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
      cay_raw_rule r;
      bit covered = 1'b0;
      if (!next.has(i)) continue;
      r = next.rules[i];
      foreach (chosen[k]) begin
        cay_acl_pkg::cay_class_entry_t c = next_class[k];
        if ((c.vrf_care & ~r.vrf_mask) == 0 && (c.next_hdr_care & ~r.next_hdr_mask) == 0 &&
            ((r.vrf_value ^ c.vrf_value) & c.vrf_care) == 0 &&
            ((r.next_hdr_value ^ c.next_hdr_value) & c.next_hdr_care) == 0)
          covered = 1'b1;
      end
      if (!covered) next_default_mask[i/128] = 1'b1;
    end
  endfunction

  // Collect referenced prefixes
  function void referenced(cay_rule_set set, int dir, output cay_prefix_t list[$],
                           output bit zero);
    bit seen[logic [135:0]];
    cay_prefix_t extra[$];
    list.delete();
    zero = 1'b0;
    if (set == null) return;
    for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
      cay_prefix_t p;
      if (!set.has(i)) continue;
      p = (dir == 0) ? set.rules[i].src : set.rules[i].dst;
      p = make_prefix(p.addr, p.len);
      if (p.len == 0) zero = 1'b1;
      else if (!seen.exists(prefix_key(p))) begin
        seen[prefix_key(p)] = 1'b1;
        list.push_back(p);
      end
    end
    extra = set.extra_prefixes[dir];
    foreach (extra[i]) begin
      cay_prefix_t p = make_prefix(extra[i].addr, extra[i].len);
      if (p.len == 0) zero = 1'b1;
      else if (!seen.exists(prefix_key(p))) begin
        seen[prefix_key(p)] = 1'b1;
        list.push_back(p);
      end
    end
  endfunction

  function bit same_prefixes(cay_prefix_t a[$], bit zero_a, cay_prefix_t b[$], bit zero_b);
    bit seen[logic [135:0]];
    if (zero_a != zero_b || a.size() != b.size()) return 1'b0;
    foreach (a[i]) seen[prefix_key(a[i])] = 1'b1;
    foreach (b[i]) if (!seen.exists(prefix_key(b[i]))) return 1'b0;
    return 1'b1;
  endfunction

  function void push(ref cay_axi_write_t q[$], input cay_acl_pkg::cay_table_e t,
                     input int unsigned index, input logic [cay_acl_pkg::StagingBits-1:0] image,
                     input int unsigned bits, input bit after);
    push_table_write(q, t, index, image, bits);
    if (after) table_writes_after++;
    else table_writes_before++;
  endfunction

  function cay_acl_pkg::cay_trie_result_t result_entry(bit [1:0] valid,
                                                        cay_acl_pkg::cay_label_t half0,
                                                        cay_acl_pkg::cay_label_t half1);
    cay_acl_pkg::cay_trie_result_t r;
    r.valid = valid;
    r.half[0] = half0;
    r.half[1] = half1;
    return r;
  endfunction

  // Trie, result and root writes
  function void trie_writes(int dir);
    bit next = !current_epoch;
    bit [1:0] now_only = current_epoch ? 2'b10 : 2'b01;
    bit [1:0] next_only = ~now_only;
    cay_acl_pkg::cay_table_e trie_table = dir ? cay_acl_pkg::TableDstTrie : cay_acl_pkg::TableSrcTrie;
    cay_acl_pkg::cay_table_e result_table = dir ? cay_acl_pkg::TableDstResult :
        cay_acl_pkg::TableSrcResult;
    cay_acl_pkg::cay_table_e root_table = dir ? cay_acl_pkg::TableDstRoot : cay_acl_pkg::TableSrcRoot;

    if (image_replaced[dir]) begin
      // Write new trie, retire old one. Old words lose their next-epoch valid bit before the
      // flip, so a stray walk of the new epoch raises an epoch fault instead of reading them.
      if (next_image[dir] != null) begin
        foreach (next_image[dir].word[k])
          push(before_flip, trie_table, k, next_image[dir].word_with_valid(k, next_only),
               TrieImageBits, 0);
        foreach (next_image[dir].result_key[r]) begin
          cay_acl_pkg::cay_label_t l = next_encoder[dir].lookup(
              prefix_from_key(next_image[dir].result_key[r]));
          push(before_flip, result_table, r, result_entry(next_only, l, l), ResultImageBits, 0);
          push(after_flip, result_table, r, result_entry(2'b11, l, l), ResultImageBits, 1);
        end
        foreach (next_image[dir].word[k])
          push(after_flip, trie_table, k, next_image[dir].word_with_valid(k, 2'b11),
               TrieImageBits, 1);
      end
      if (cur_image[dir] != null) begin
        foreach (cur_image[dir].word[k]) begin
          push(before_flip, trie_table, k, cur_image[dir].word_with_valid(k, now_only),
               TrieImageBits, 0);
          push(after_flip, trie_table, k, cur_image[dir].word_with_valid(k, 2'b00),
               TrieImageBits, 1);
        end
        foreach (cur_image[dir].result_key[r]) begin
          cay_acl_pkg::cay_label_t l = cur_encoder[dir].lookup(
              prefix_from_key(cur_image[dir].result_key[r]));
          push(before_flip, result_table, r, result_entry(now_only, l, l), ResultImageBits, 0);
          push(after_flip, result_table, r, result_entry(2'b00, l, l), ResultImageBits, 1);
        end
      end

      // Point the next root at it
      begin
        cay_acl_pkg::cay_trie_root_t root = '0;
        if (next_image[dir] != null) root = next_image[dir].root;
        push(before_flip, root_table, 0, root, RootImageBits, 0);
      end
    end else if (image_delta[dir]) begin
      delta_writes(dir);
    end else if (next_image[dir] != null) begin
      // Rewrite changed labels in place
      foreach (next_image[dir].result_key[r]) begin
        cay_prefix_t p = prefix_from_key(next_image[dir].result_key[r]);
        cay_acl_pkg::cay_label_t old_label = cur_encoder[dir].lookup(p);
        cay_acl_pkg::cay_label_t new_label = next_encoder[dir].lookup(p);
        cay_acl_pkg::cay_label_t half[2];
        if (old_label == new_label) continue;
        half[current_epoch] = old_label;
        half[next] = new_label;
        push(before_flip, result_table, r, result_entry(2'b11, half[0], half[1]),
             ResultImageBits, 0);
        push(after_flip, result_table, r, result_entry(2'b11, new_label, new_label),
             ResultImageBits, 1);
        results_written++;
        labels_changed++;
      end
    end
  endfunction

  // Check that an in-place update changes no word the current epoch uses
  function bit delta_safe(int dir, output string reason);
    cay_trie_image o = cur_image[dir];
    cay_trie_image n = next_image[dir];
    reason = "";
    foreach (n.word[k]) begin
      if (!o.word.exists(k) || o.word[k] == n.word[k]) continue;
      if (n.word[k][1023] != cay_acl_pkg::WordLeaf || o.word[k][1023] != cay_acl_pkg::WordLeaf) begin
        reason = $sformatf("word %0d:%0d would change while in use", k / 1024, k % 1024);
        return 1'b0;
      end
      for (int r = 0; r < 4; r++) begin
        if (n.leaf_used[k][r] && (!o.leaf_used[k][r] || n.word[k][144*r+:144] != o.word[k][144*r+:144])) begin
          reason = $sformatf("leaf record %0d:%0d.%0d would change while in use", k / 1024, k % 1024, r);
          return 1'b0;
        end
      end
    end
    foreach (n.result_key[r]) begin
      if (o.result_key.exists(r) && o.result_key[r] != n.result_key[r]) begin
        reason = $sformatf("result %0d would change prefix while in use", r);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Writes of an in-place trie change. New words and results are written valid in the next epoch
  // and retired as valid in both. Freed ones lose their next-epoch bit before the FLIP and the
  // other bit after it, so that a retire write never changes what the current epoch uses.
  function void delta_writes(int dir);
    bit next = !current_epoch;
    bit [1:0] now_only = current_epoch ? 2'b10 : 2'b01;
    bit [1:0] next_only = ~now_only;
    cay_trie_image o = cur_image[dir];
    cay_trie_image n = next_image[dir];
    cay_acl_pkg::cay_table_e trie_table = dir ? cay_acl_pkg::TableDstTrie : cay_acl_pkg::TableSrcTrie;
    cay_acl_pkg::cay_table_e result_table = dir ? cay_acl_pkg::TableDstResult :
        cay_acl_pkg::TableSrcResult;
    cay_acl_pkg::cay_table_e root_table = dir ? cay_acl_pkg::TableDstRoot : cay_acl_pkg::TableSrcRoot;

    // Words
    foreach (n.word[k]) begin
      if (!o.word.exists(k)) begin
        push(before_flip, trie_table, k, n.word_with_valid(k, next_only), TrieImageBits, 0);
        push(after_flip, trie_table, k, n.word_with_valid(k, 2'b11), TrieImageBits, 1);
        trie_words_written++;
      end else if (o.word[k] != n.word[k]) begin
        logic [1023:0] w = o.word_with_valid(k, 2'b11);
        for (int r = 0; r < 4; r++) if (o.leaf_used[k][r] && !n.leaf_used[k][r]) w[144*r+142+:2] = now_only;
        push(before_flip, trie_table, k, w, TrieImageBits, 0);
        push(after_flip, trie_table, k, n.word_with_valid(k, 2'b11), TrieImageBits, 1);
      end
    end
    foreach (o.word[k]) begin
      if (n.word.exists(k)) continue;
      push(before_flip, trie_table, k, o.word_with_valid(k, now_only), TrieImageBits, 0);
      push(after_flip, trie_table, k, o.word_with_valid(k, 2'b00), TrieImageBits, 1);
      trie_words_freed++;
    end

    // Results
    foreach (n.result_key[r]) begin
      cay_prefix_t p = prefix_from_key(n.result_key[r]);
      cay_acl_pkg::cay_label_t new_label = next_encoder[dir].lookup(p);
      if (!o.result_key.exists(r)) begin
        push(before_flip, result_table, r, result_entry(next_only, new_label, new_label),
             ResultImageBits, 0);
        push(after_flip, result_table, r, result_entry(2'b11, new_label, new_label), ResultImageBits, 1);
        results_written++;
      end else begin
        cay_acl_pkg::cay_label_t old_label = cur_encoder[dir].lookup(p);
        cay_acl_pkg::cay_label_t half[2];
        if (old_label == new_label) continue;
        half[current_epoch] = old_label;
        half[next] = new_label;
        push(before_flip, result_table, r, result_entry(2'b11, half[0], half[1]), ResultImageBits, 0);
        push(after_flip, result_table, r, result_entry(2'b11, new_label, new_label), ResultImageBits, 1);
        results_written++;
        labels_changed++;
      end
    end
    foreach (o.result_key[r]) begin
      cay_acl_pkg::cay_label_t l;
      if (n.result_key.exists(r)) continue;
      l = cur_encoder[dir].lookup(prefix_from_key(o.result_key[r]));
      push(before_flip, result_table, r, result_entry(now_only, l, l), ResultImageBits, 0);
      push(after_flip, result_table, r, result_entry(2'b00, l, l), ResultImageBits, 1);
    end

    if (n.root != o.root) push(before_flip, root_table, 0, n.root, RootImageBits, 0);
  endfunction

  // Choose how to label one direction
  function bit encode_direction(int d, cay_prefix_t prefixes[$], output string reason);
    if (relabel_roots[d].size() != 0)
      return next_encoder[d].relabel_below(cur_encoder[d], prefixes, relabel_roots[d], relabel_scheme,
                                           reason);
    if (cur_encoder[d].pfx.size() == 0 || cur_encoder[d].scheme != scheme || prefixes.size() == 0)
      return next_encoder[d].encode(prefixes, scheme, reason);
    return next_encoder[d].encode_from(cur_encoder[d], prefixes, reason);
  endfunction

  // Stage the next rule set
  function bit stage(cay_rule_set next, output string reason);
    cay_prefix_t prefixes[2][$];
    bit zero[2];
    cay_prefix_t cur_prefixes[$];
    bit cur_zero;

    reason = "";
    last_ok = 1'b0;
    before_flip.delete();
    after_flip.delete();
    table_writes_before = 0;
    table_writes_after = 0;
    trie_words_written = 0;
    trie_words_freed = 0;
    results_written = 0;
    labels_changed = 0;
    next_set = null;

    // Check what the build can express
    for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
      if (!next.has(i)) continue;
      if (!src_trie_en && next.rules[i].src.len != 0) begin
        reason = $sformatf("rule %0d has a source prefix but the source trie is absent", i);
        last_reason = reason;
        return 1'b0;
      end
      if (next.rules[i].src.len > 128 || next.rules[i].dst.len > 128) begin
        reason = $sformatf("rule %0d has a prefix longer than 128", i);
        last_reason = reason;
        return 1'b0;
      end
      if (retained(next, i) && !next.rules[i].same_fields(current_set.rules[i])) begin
        reason = $sformatf("rule %0d changes more than its prefixes while valid", i);
        last_reason = reason;
        return 1'b0;
      end
    end
    if (!src_trie_en && next.extra_prefixes[0].size() != 0) begin
      reason = "source prefixes but the source trie is absent";
      last_reason = reason;
      return 1'b0;
    end
    if (!allocate_ranges(next, reason)) begin
      last_reason = reason;
      return 1'b0;
    end

    // Encode labels, build tries
    for (int d = 0; d < 2; d++) begin
      next_encoder[d] = new();
      next_image[d] = null;
      image_replaced[d] = 1'b0;
      image_delta[d] = 1'b0;
      referenced(next, d, prefixes[d], zero[d]);
      if (d == 0 && !src_trie_en) begin
        void'(next_encoder[d].encode(prefixes[d], scheme, reason));
        continue;
      end
      if (!encode_direction(d, prefixes[d], reason)) begin
        reason = $sformatf("%s labels: %s", field_name(d), reason);
        last_reason = reason;
        return 1'b0;
      end
      referenced(current_set, d, cur_prefixes, cur_zero);
      if (cur_image[d] != null && same_prefixes(prefixes[d], zero[d], cur_prefixes, cur_zero)) begin
        next_image[d] = cur_image[d];
      end else if (prefixes[d].size() == 0 && !zero[d]) begin
        image_replaced[d] = (cur_image[d] != null);
      end else if (cur_image[d] != null) begin
        if (!builder.update(cur_image[d], prefixes[d], zero[d], next_image[d]) ||
            !delta_safe(d, builder.reason)) begin
          reason = $sformatf("%s trie: %s", field_name(d), builder.reason);
          last_reason = reason;
          return 1'b0;
        end
        image_delta[d] = 1'b1;
      end else begin
        bit busy_words[int];
        bit busy_results[int];
        if (cur_image[d] != null) begin
          foreach (cur_image[d].word[k]) busy_words[k] = 1'b1;
          foreach (cur_image[d].result_key[r]) busy_results[r] = 1'b1;
        end
        // Leave room in every stage for later changes in place, unless the set needs it
        builder.reserve = stage_reserve;
        if (!builder.build(prefixes[d], zero[d], busy_words, busy_results, next_image[d])) begin
          builder.reserve = 0;
          if (!builder.build(prefixes[d], zero[d], busy_words, busy_results, next_image[d])) begin
            reason = $sformatf("%s trie: %s", field_name(d), builder.reason);
            last_reason = reason;
            return 1'b0;
          end
        end
        image_replaced[d] = 1'b1;
      end
    end
    build_classes(next);

    // Trie words, results and roots
    for (int d = (src_trie_en ? 0 : 1); d < 2; d++) trie_writes(d);

    // Delete, rewrite and add rules
    for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
      bit was = current_set.has(i);
      bit will = next.has(i);
      if (was && !will) begin
        push(before_flip, cay_acl_pkg::TableRuleValid, i, '0, RuleValidImageBits, 0);
      end else if (will) begin
        cay_acl_pkg::cay_rule_write_t img = rule_image(next.rules[i], next_encoder,
                                                       next_rule_slot[0][i], next_rule_slot[1][i]);
        if (was) begin
          cay_acl_pkg::cay_rule_write_t old = rule_image(current_set.rules[i], cur_encoder,
                                                         cur_rule_slot[0][i], cur_rule_slot[1][i]);
          if (old == img) continue;
        end else begin
          push(before_flip, cay_acl_pkg::TableAction, i, next.rules[i].action, ActionImageBits, 0);
        end
        push(before_flip, cay_acl_pkg::TableRule, i, img, RuleImageBits, 0);
      end
    end

    // Write changed flop tables
    if (port_range_en) begin
      for (int f = 0; f < 2; f++) begin
        for (int k = 0; k < int'(cay_acl_pkg::RangeCount); k++) begin
          if (next_range[f][k] != cur_range[f][k])
            push(before_flip, f ? cay_acl_pkg::TableDstRange : cay_acl_pkg::TableSrcRange, k,
                 next_range[f][k], RangeImageBits, 0);
        end
      end
    end
    foreach (next_class[k]) begin
      if (next_class[k] != cur_class[k])
        push(before_flip, cay_acl_pkg::TableClass, k, next_class[k], ClassImageBits, 0);
    end
    if (next_default_mask != cur_default_mask)
      push(before_flip, cay_acl_pkg::TableDefaultMask, 0, next_default_mask, MaskImageBits, 0);
    if (next.default_action != current_set.default_action)
      push(before_flip, cay_acl_pkg::TableDefaultAction, 0, next.default_action, ActionImageBits, 0);

    // Clear counters of new rules
    if (counters_en) begin
      for (int i = 0; i < int'(cay_acl_pkg::RuleCount); i++) begin
        if (next.has(i) && !current_set.has(i)) begin
          push_read(before_flip, cay_acl_pkg::TableCounter, i, 1'b1);
          table_writes_before++;
        end
      end
    end

    next_set = next;
    last_ok = 1'b1;
    last_reason = "";
    return 1'b1;
  endfunction

  function void emit_before_flip(ref cay_axi_write_t q[$]);
    foreach (before_flip[i]) q.push_back(before_flip[i]);
  endfunction

  function void emit_flip(ref cay_axi_write_t q[$]);
    push_flip(q);
  endfunction

  function void emit_after_flip(ref cay_axi_write_t q[$]);
    foreach (after_flip[i]) q.push_back(after_flip[i]);
  endfunction

  // Move to the staged epoch
  function void flipped();
    current_epoch = !current_epoch;
    if (next_set == null) return;
    current_set = next_set;
    next_set = null;
    for (int d = 0; d < 2; d++) begin
      cur_encoder[d] = next_encoder[d];
      cur_image[d] = next_image[d];
    end
    cur_range = next_range;
    cur_rule_slot = next_rule_slot;
    cur_class = next_class;
    cur_default_mask = next_default_mask;
    relabel_roots[0].delete();
    relabel_roots[1].delete();
  endfunction

  // Re-encode the same rules
  function void reencode(int new_scheme);
    string reason;
    scheme = new_scheme;
    if (!stage(current_set.clone(), reason))
      $display("host: re-encode to scheme %0d rejected: %s", new_scheme, reason);
  endfunction

  // Re-encode the subtrees below some prefixes of one direction
  function bit reencode_below(int dir, cay_prefix_t roots[$], int new_scheme, output string reason);
    bit ok;
    relabel_roots[dir] = roots;
    relabel_scheme = new_scheme;
    ok = stage(current_set.clone(), reason);
    if (!ok) relabel_roots[dir].delete();
    return ok;
  endfunction

  // Two rules that some key can match together
  function automatic bit prefixes_meet(cay_prefix_t a, cay_prefix_t b);
    int unsigned len = (a.len < b.len) ? a.len : b.len;
    return ((a.addr ^ b.addr) & prefix_mask(len)) == '0;
  endfunction

  function bit rules_overlap(cay_raw_rule a, cay_raw_rule b);
    if (!prefixes_meet(a.src, b.src) || !prefixes_meet(a.dst, b.dst)) return 1'b0;
    if (a.sport_hi < b.sport_lo || b.sport_hi < a.sport_lo) return 1'b0;
    if (a.dport_hi < b.dport_lo || b.dport_hi < a.dport_lo) return 1'b0;
    if (a.sport_lo > a.sport_hi || b.sport_lo > b.sport_hi) return 1'b0;
    if (a.dport_lo > a.dport_hi || b.dport_lo > b.dport_hi) return 1'b0;
    if (((a.next_hdr_value ^ b.next_hdr_value) & a.next_hdr_mask & b.next_hdr_mask) != 0) return 1'b0;
    if (((a.tcp_flags_value ^ b.tcp_flags_value) & a.tcp_flags_mask & b.tcp_flags_mask) != 0) return 1'b0;
    if (((a.dscp_value ^ b.dscp_value) & a.dscp_mask & b.dscp_mask) != 0) return 1'b0;
    if (((a.vrf_value ^ b.vrf_value) & a.vrf_mask & b.vrf_mask) != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Free index for a rule that must sit at position place, counted in half indices: 2i is the
  // place of rule i and 2i-1 the gap above it. The index must be free in the current epoch, and
  // no rule that overlaps the new one may lie between the index and the place, so that every
  // key keeps the winner that the intended order gives.
  function int free_index(cay_raw_rule r, int from, int place, output string reason);
    int best = -1;
    int nearest = -1;
    int blocker = -1;
    reason = "";
    for (int f = 0; f < int'(cay_acl_pkg::RuleCount); f++) begin
      int lo;
      int hi;
      int first_block = -1;
      if (current_set.has(f)) continue;
      lo = (2 * f < place) ? 2 * f : place;
      hi = (2 * f < place) ? place : 2 * f;
      for (int y = (lo + 2) / 2; 2 * y < hi; y++) begin
        if (y == from || !current_set.has(y)) continue;
        if (rules_overlap(r, current_set.rules[y])) begin
          first_block = y;
          break;
        end
      end
      if (nearest < 0 || (2 * f - place) * (2 * f - place) < (2 * nearest - place) * (2 * nearest - place)) begin
        nearest = f;
        blocker = first_block;
      end
      if (first_block >= 0) continue;
      if (best < 0 || (2 * f - place) * (2 * f - place) < (2 * best - place) * (2 * best - place))
        best = f;
    end
    if (best < 0) begin
      if (nearest < 0) reason = $sformatf("no rule index is free in epoch %0d", current_epoch);
      else
        reason = $sformatf("no free index keeps the order: rule %0d overlaps the new rule and lies between the nearest free index %0d and its place",
                           blocker, nearest);
    end
    return best;
  endfunction

  // Modify a rule's fields at a free index of the same priority
  function bit modify_rule(int from, cay_raw_rule r, output int placed, output string reason);
    cay_rule_set next;
    placed = -1;
    if (!current_set.has(from)) begin
      reason = $sformatf("rule %0d is not valid", from);
      return 1'b0;
    end
    next = current_set.clone();
    if (r.same_fields(current_set.rules[from])) begin
      placed = from;
    end else begin
      placed = free_index(r, from, 2 * from, reason);
      if (placed < 0) return 1'b0;
      next.rules[from] = null;
    end
    next.rules[placed] = r.clone();
    return stage(next, reason);
  endfunction

  // Move a rule to just above rule target, or below every rule when target is negative
  function bit move_rule(int from, int target, output int placed, output string reason);
    cay_rule_set next;
    int place = (target < 0) ? 2 * int'(cay_acl_pkg::RuleCount) : 2 * target - 1;
    placed = -1;
    if (!current_set.has(from)) begin
      reason = $sformatf("rule %0d is not valid", from);
      return 1'b0;
    end
    placed = free_index(current_set.rules[from], from, place, reason);
    if (placed < 0) return 1'b0;
    next = current_set.clone();
    next.rules[placed] = next.rules[from];
    next.rules[from] = null;
    return stage(next, reason);
  endfunction

  // Free words per stage
  function string stage_free(int dir, bit staged);
    cay_trie_image img = staged ? next_image[dir] : cur_image[dir];
    string s = "";
    for (int k = 1; k < int'(cay_acl_pkg::StageCount); k++)
      s = {s, $sformatf(" %0d", int'(cay_acl_pkg::StageWords) - (img == null ? 0 : int'(img.stage_words[k])))};
    return s;
  endfunction

  // Words used per stage
  function string stage_usage(int dir, bit staged);
    cay_trie_image img = staged ? next_image[dir] : cur_image[dir];
    string s = "";
    if (img == null) return "empty";
    for (int k = 1; k < int'(cay_acl_pkg::StageCount); k++) s = {s, $sformatf(" %0d", img.stage_words[k])};
    return s;
  endfunction
endclass

// Prefixes of the capacity shapes
class cay_shape_source;
  int shape;
  int unsigned serial;
  bit seen[logic [135:0]];
  logic [127:0] base = 128'h2001_0db8_0000_0000_0000_0000_0000_0000;

  function new(int shape);
    this.shape = shape;
    serial = 0;
  endfunction

  function string name();
    case (shape)
      0: return "clustered";
      1: return "one host per /64";
      2: return "random hosts in 32 /64s";
      default: return "::1 and ::2 per /64";
    endcase
  endfunction

  function cay_prefix_t candidate();
    logic [127:0] random = {$urandom, $urandom, $urandom, $urandom};
    case (shape)
      0: begin
        int unsigned lengths[6] = '{40, 48, 52, 56, 60, 64};
        logic [127:0] a = base | (128'(($urandom % 16) * 256) << 80) | (random >> 40);
        return make_prefix(a, lengths[$urandom_range(0, 5)]);
      end
      1: return make_prefix(base | (128'(serial) << 64) | 128'd1, 128);
      2: return make_prefix(base | (128'(32'h000a_0000 + $urandom_range(0, 31)) << 64) |
                            128'({$urandom, $urandom}), 128);
      default: return make_prefix(base | (128'(32'h0001_0000 + serial / 2) << 64) | 128'(serial % 2 + 1), 128);
    endcase
  endfunction

  // Draw a prefix not drawn before
  function cay_prefix_t draw();
    cay_prefix_t p;
    do begin
      p = candidate();
      serial++;
    end while (seen.exists(prefix_key(p)));
    seen[prefix_key(p)] = 1'b1;
    return p;
  endfunction
endclass
