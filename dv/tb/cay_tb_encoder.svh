// Hierarchical label encoder

typedef enum int {
  SchemeBasic     = 0,
  SchemeExclusive = 1,
  SchemeAdaptive  = 2
} cay_scheme_e;

class cay_label_encoder;
  int unsigned budget = cay_acl_pkg::LabelWidth;
  int scheme = SchemeAdaptive;
  int unsigned relabeled;

  // Prefixes, shortest first
  cay_prefix_t pfx[$];
  int          parent[$];
  int          first_child[$];
  int          next_sibling[$];
  int          root_first;
  int          index_of[logic [135:0]];

  // Labels, MSB aligned
  logic [cay_acl_pkg::LabelWidth-1:0] label[$];
  int unsigned                        label_len[$];
  int unsigned                        max_len;
  int unsigned                        level_width[$];

  // Build the nesting tree
  function void build_tree(cay_prefix_t prefixes[$]);
    logic [135:0] keys[$];
    int unsigned lengths[$];
    bit seen_len[int unsigned];
    int last_child[$];

    pfx.delete();
    parent.delete();
    first_child.delete();
    next_sibling.delete();
    index_of.delete();
    root_first = -1;

    foreach (prefixes[i]) begin
      cay_prefix_t p = make_prefix(prefixes[i].addr, prefixes[i].len);
      if (p.len == 0) continue;
      if (index_of.exists(prefix_key(p))) continue;
      index_of[prefix_key(p)] = 0;
      keys.push_back(prefix_key(p));
    end
    keys.sort();
    foreach (keys[i]) begin
      pfx.push_back(prefix_from_key(keys[i]));
      index_of[keys[i]] = i;
      if (!seen_len.exists(pfx[i].len)) begin
        seen_len[pfx[i].len] = 1'b1;
        lengths.push_back(pfx[i].len);
      end
    end

    // Find nearest ancestors
    foreach (pfx[i]) begin
      int found = -1;
      for (int k = lengths.size() - 1; k >= 0; k--) begin
        logic [135:0] key;
        if (lengths[k] >= pfx[i].len) continue;
        key = prefix_key(make_prefix(pfx[i].addr, lengths[k]));
        if (index_of.exists(key)) begin
          found = index_of[key];
          break;
        end
      end
      parent.push_back(found);
      first_child.push_back(-1);
      next_sibling.push_back(-1);
      last_child.push_back(-1);
    end

    // Link children
    begin
      int root_last = -1;
      foreach (pfx[i]) begin
        int p = parent[i];
        if (p < 0) begin
          if (root_last < 0) root_first = i;
          else next_sibling[root_last] = i;
          root_last = i;
        end else begin
          if (last_child[p] < 0) first_child[p] = i;
          else next_sibling[last_child[p]] = i;
          last_child[p] = i;
        end
      end
    end
  endfunction

  function int child_count(int node);
    int n = 0;
    for (int c = (node < 0) ? root_first : first_child[node]; c >= 0; c = next_sibling[c]) n++;
    return n;
  endfunction

  function int level_of(int node);
    int n = 0;
    for (int p = node; p >= 0; p = parent[p]) n++;
    return n;
  endfunction

  // Bit stream below the parent
  function logic [135:0] stream_of(int node);
    int unsigned above = (parent[node] < 0) ? 0 : pfx[parent[node]].len;
    logic [127:0] bits = pfx[node].addr << above;
    return {8'(pfx[node].len - above), bits};
  endfunction

  function automatic int unsigned bits_for(longint unsigned count);
    int unsigned w = 1;
    while ((longint'(1) << w) < count) w++;
    return w;
  endfunction

  // Assign labels
  function bit encode(cay_prefix_t prefixes[$], int scheme, output string reason);
    longint unsigned value[$];
    int unsigned id_len[$];
    longint unsigned id[$];
    int unsigned levels;

    reason = "";
    this.scheme = scheme;
    build_tree(prefixes);
    label.delete();
    label_len.delete();
    level_width.delete();
    max_len = 0;
    foreach (pfx[i]) begin
      id.push_back(0);
      id_len.push_back(0);
    end

    levels = 0;
    foreach (pfx[i]) begin
      int l = level_of(i);
      if (l > levels) levels = l;
    end

    case (scheme)
      SchemeBasic: begin
        // Number bit streams per level
        int unsigned ids[logic [135:0]][int];
        int unsigned counts[int];
        for (int l = 1; l <= levels; l++) counts[l] = 0;
        foreach (pfx[i]) begin
          int l = level_of(i);
          logic [135:0] s = stream_of(i);
          if (!ids.exists(s) || !ids[s].exists(l)) begin
            ids[s][l] = counts[l];
            counts[l]++;
          end
          id[i] = ids[s][l];
        end
        level_width.push_back(0);
        for (int l = 1; l <= levels; l++) level_width.push_back(bits_for(counts[l]));
        foreach (pfx[i]) id_len[i] = level_width[level_of(i)];
      end

      SchemeExclusive: begin
        // Number siblings per parent
        level_width.push_back(0);
        for (int l = 1; l <= levels; l++) level_width.push_back(1);
        for (int node = -1; node < int'(pfx.size()); node++) begin
          int n = 0;
          int l;
          if (node >= 0 && first_child[node] < 0) continue;
          l = (node < 0) ? 1 : level_of(node) + 1;
          for (int c = (node < 0) ? root_first : first_child[node]; c >= 0; c = next_sibling[c]) begin
            id[c] = n;
            n++;
          end
          if (bits_for(n) > level_width[l]) level_width[l] = bits_for(n);
        end
        foreach (pfx[i]) id_len[i] = level_width[level_of(i)];
      end

      SchemeAdaptive: begin
        // Encode bottom up
        int unsigned need[$];
        foreach (pfx[i]) need.push_back(0);
        for (int node = int'(pfx.size()) - 1; node >= -1; node--) begin
          int unsigned top;
          if (node >= 0 && first_child[node] < 0) continue;
          top = assign_prefix_free(node, need, id, id_len);
          if (node >= 0) need[node] = top;
          if (top > 63) begin
            reason = "label nesting far beyond the label budget";
            return 1'b0;
          end
        end
      end

      default: begin
        reason = $sformatf("unknown scheme %0d", scheme);
        return 1'b0;
      end
    endcase

    // Concatenate IDs
    foreach (pfx[i]) begin
      int unsigned len;
      longint unsigned v;
      if (parent[i] < 0) begin
        len = 0;
        v = 0;
      end else begin
        len = label_len[parent[i]];
        v = value[parent[i]];
      end
      len += id_len[i];
      if (len > 63) begin
        reason = "label nesting far beyond the label budget";
        return 1'b0;
      end
      v = (v << id_len[i]) | id[i];
      value.push_back(v);
      label_len.push_back(len);
      if (len > max_len) max_len = len;
      if (len > budget) begin
        label.push_back('0);
        reason = $sformatf("%s needs a %0d-bit label, over the %0d-bit budget",
                           prefix_string(pfx[i]), len, budget);
        return 1'b0;
      end
      label.push_back(cay_acl_pkg::LabelWidth'(v << (budget - len)));
    end

    return unique_labels(reason);
  endfunction

  // Check labels are unique
  function bit unique_labels(output string reason);
    int owner[logic [31:0]];
    reason = "";
    foreach (pfx[i]) begin
      logic [31:0] k = {7'(label_len[i]), 5'd0, label[i]};
      if (owner.exists(k)) begin
        reason = $sformatf("%s and %s share a label", prefix_string(pfx[owner[k]]),
                           prefix_string(pfx[i]));
        return 1'b0;
      end
      owner[k] = i;
    end
    return 1'b1;
  endfunction

  function automatic logic [cay_acl_pkg::LabelWidth-1:0] span(int unsigned len);
    if (len == 0) return '0;
    return ~20'd0 << (20 - len);
  endfunction

  // Label bits from position from up to to, as a number
  function automatic longint unsigned code_bits(logic [19:0] l, int unsigned from, int unsigned to);
    if (to <= from) return 0;
    return longint'(l >> (20 - to)) & ((longint'(1) << (to - from)) - 1);
  endfunction

  // Sibling codes of one group, kept prefix-free
  longint unsigned group_codes[logic [31:0]];
  bit group_inner[logic [31:0]];
  longint unsigned inner_by_len[int][$];

  function automatic logic [31:0] code_key(int unsigned len, longint unsigned value);
    return {6'(len), 26'(value)};
  endfunction

  function bit code_fits(int unsigned len, longint unsigned value);
    if (group_inner.exists(code_key(len, value))) return 1'b0;
    for (int unsigned m = 1; m <= len; m++)
      if (group_codes.exists(code_key(m, value >> (len - m)))) return 1'b0;
    return 1'b1;
  endfunction

  function void code_add(int unsigned len, longint unsigned value, int owner);
    group_codes[code_key(len, value)] = owner;
    for (int unsigned m = 0; m < len; m++) begin
      logic [31:0] k = code_key(m, value >> (len - m));
      if (!group_inner.exists(k)) begin
        group_inner[k] = 1'b1;
        inner_by_len[m].push_back(value >> (len - m));
      end
    end
  endfunction

  // Shortest code that keeps the group prefix-free
  function bit code_free(int unsigned room, output int unsigned len, output longint unsigned value);
    for (int unsigned m = 0; m < room; m++) begin
      if (!inner_by_len.exists(m)) break;
      foreach (inner_by_len[m][i]) begin
        for (int b = 0; b < 2; b++) begin
          longint unsigned v = (inner_by_len[m][i] << 1) | b;
          if (!group_codes.exists(code_key(m + 1, v)) && !group_inner.exists(code_key(m + 1, v))) begin
            len = m + 1;
            value = v;
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function void set_label(int i, int p, int unsigned len, longint unsigned value);
    int unsigned above = (p < 0) ? 0 : label_len[p];
    logic [19:0] base = (p < 0) ? '0 : label[p];
    label[i] = base | cay_acl_pkg::LabelWidth'(value << (budget - above - len));
    label_len[i] = above + len;
  endfunction

  // Label one group of siblings, keeping every code that still fits
  function bit assign_group(cay_label_encoder old, int p, output string reason);
    int kids[$];
    int pending[$];
    int op = -1;
    int unsigned above = (p < 0) ? 0 : label_len[p];
    reason = "";
    group_codes.delete();
    group_inner.delete();
    inner_by_len.delete();
    group_inner[code_key(0, 0)] = 1'b1;
    inner_by_len[0].push_back(0);
    if (p >= 0) op = old.find(pfx[p]);
    for (int c = (p < 0) ? root_first : first_child[p]; c >= 0; c = next_sibling[c]) kids.push_back(c);

    // Keep codes below an unchanged ancestor
    foreach (kids[k]) begin
      int c = kids[k];
      int j = old.find(pfx[c]);
      bit keep = 1'b0;
      if (j >= 0 && (p < 0 || op >= 0)) begin
        int unsigned old_above = (p < 0) ? 0 : old.label_len[op];
        int unsigned old_len = old.label_len[j];
        if (old_len > old_above && (p < 0 || (old.label[j] & span(old_above)) == old.label[op]) &&
            above + old_len - old_above <= budget) begin
          longint unsigned v = code_bits(old.label[j], old_above, old_len);
          if (code_fits(old_len - old_above, v)) begin
            code_add(old_len - old_above, v, c);
            set_label(c, p, old_len - old_above, v);
            keep = 1'b1;
            if (label[c] != old.label[j] || label_len[c] != old_len) relabeled++;
          end
        end
      end
      if (!keep) pending.push_back(c);
    end

    // Give new codes, splitting a sibling's code when the group is full
    foreach (pending[k]) begin
      int c = pending[k];
      int unsigned len;
      longint unsigned v;
      if (!code_free(budget - above, len, v)) begin
        int split = -1;
        int unsigned split_len = 0;
        longint unsigned split_value = 0;
        foreach (group_codes[key]) begin
          int unsigned l = key[31:26];
          int s = int'(group_codes[key]);
          if (above + l + 1 > budget) continue;
          if (split < 0 || (first_child[s] < 0 && first_child[split] >= 0) ||
              ((first_child[s] < 0) == (first_child[split] < 0) && l < split_len)) begin
            split = s;
            split_len = l;
            split_value = key[25:0];
          end
        end
        if (split < 0) begin
          reason = $sformatf("no free label for %s below %s within the %0d-bit budget",
                             prefix_string(pfx[c]), p < 0 ? "the root" : prefix_string(pfx[p]),
                             budget);
          return 1'b0;
        end
        group_codes.delete(code_key(split_len, split_value));
        code_add(split_len + 1, split_value << 1, split);
        set_label(split, p, split_len + 1, split_value << 1);
        relabeled++;
        len = split_len + 1;
        v = (split_value << 1) | 1;
      end
      code_add(len, v, c);
      set_label(c, p, len, v);
      if (old.find(pfx[c]) >= 0) relabeled++;
    end
    return 1'b1;
  endfunction

  // Assign labels from an earlier encoding. Retained prefixes keep their labels, and a prefix
  // that changes takes a free code among its siblings, so only its own subtree is relabeled.
  function bit encode_from(cay_label_encoder old, cay_prefix_t prefixes[$], output string reason);
    int groups[$];
    reason = "";
    scheme = old.scheme;
    relabeled = 0;
    build_tree(prefixes);
    label.delete();
    label_len.delete();
    level_width.delete();
    max_len = 0;
    foreach (pfx[i]) begin
      label.push_back('0);
      label_len.push_back(0);
    end
    groups.push_back(-1);
    while (groups.size() != 0) begin
      int p = groups.pop_front();
      if (!assign_group(old, p, reason)) return 1'b0;
      for (int c = (p < 0) ? root_first : first_child[p]; c >= 0; c = next_sibling[c])
        if (first_child[c] >= 0) groups.push_back(c);
    end
    foreach (pfx[i]) if (label_len[i] > max_len) max_len = label_len[i];
    return unique_labels(reason);
  endfunction

  // Encode the subtrees below the given prefixes again, keeping every other label
  function bit relabel_below(cay_label_encoder old, cay_prefix_t prefixes[$], cay_prefix_t roots[$],
                             int new_scheme, output string reason);
    reason = "";
    scheme = old.scheme;
    relabeled = 0;
    build_tree(prefixes);
    label.delete();
    label_len.delete();
    level_width.delete();
    max_len = 0;
    foreach (pfx[i]) begin
      int j = old.find(pfx[i]);
      label.push_back(j >= 0 ? old.label[j] : '0);
      label_len.push_back(j >= 0 ? old.label_len[j] : 0);
    end
    foreach (roots[r]) begin
      int top = find(roots[r]);
      int stack[$];
      int below[$];
      cay_prefix_t members[$];
      cay_label_encoder sub = new();
      if (top < 0) begin
        reason = $sformatf("%s is not referenced", prefix_string(roots[r]));
        return 1'b0;
      end
      for (int c = first_child[top]; c >= 0; c = next_sibling[c]) stack.push_back(c);
      while (stack.size() != 0) begin
        int n = stack.pop_back();
        below.push_back(n);
        members.push_back(pfx[n]);
        for (int c = first_child[n]; c >= 0; c = next_sibling[c]) stack.push_back(c);
      end
      if (!sub.encode(members, new_scheme, reason)) return 1'b0;
      foreach (below[k]) begin
        int n = below[k];
        cay_acl_pkg::cay_label_t l = sub.lookup(pfx[n]);
        logic [19:0] earlier = label[n];
        int unsigned earlier_len = label_len[n];
        label_len[n] = label_len[top] + l.len;
        if (label_len[n] > budget) begin
          reason = $sformatf("%s needs a %0d-bit label, over the %0d-bit budget",
                             prefix_string(pfx[n]), label_len[n], budget);
          return 1'b0;
        end
        label[n] = label[top] | (l.label >> label_len[top]);
        if (label[n] != earlier || label_len[n] != earlier_len) relabeled++;
      end
    end
    foreach (pfx[i]) if (label_len[i] > max_len) max_len = label_len[i];
    return unique_labels(reason);
  endfunction

  // Assign prefix-free child codes
  function int unsigned assign_prefix_free(int node, ref int unsigned need[$],
                                           ref longint unsigned id[$], ref int unsigned id_len[$]);
    int kids[$];
    longint unsigned weight = 0;
    int unsigned deepest = 0;
    int unsigned total;
    longint unsigned code;
    int unsigned prev;

    for (int c = (node < 0) ? root_first : first_child[node]; c >= 0; c = next_sibling[c]) begin
      kids.push_back(c);
      if (need[c] > 40) return 64;
      weight += longint'(1) << need[c];
      if (need[c] > deepest) deepest = need[c];
    end
    total = deepest + 1;
    while ((longint'(1) << total) < weight) total++;

    // Hand out canonical codes
    begin
      int sorted[$];
      for (int need_value = int'(deepest); need_value >= 0; need_value--) begin
        foreach (kids[k]) if (need[kids[k]] == need_value) sorted.push_back(kids[k]);
      end
      kids = sorted;
    end

    code = 0;
    prev = total - need[kids[0]];
    foreach (kids[k]) begin
      int unsigned len = total - need[kids[k]];
      if (k != 0) code = (code + 1) << (len - prev);
      prev = len;
      id[kids[k]] = code;
      id_len[kids[k]] = len;
    end
    return total;
  endfunction

  function int find(cay_prefix_t p);
    logic [135:0] k = prefix_key(make_prefix(p.addr, p.len));
    return index_of.exists(k) ? index_of[k] : -1;
  endfunction

  // Look up a label
  function cay_acl_pkg::cay_label_t lookup(cay_prefix_t p);
    cay_acl_pkg::cay_label_t r;
    int i = find(p);
    r.label = '0;
    r.len = '0;
    if (i >= 0) begin
      r.label = label[i];
      r.len = cay_acl_pkg::LabelLenWidth'(label_len[i]);
    end
    return r;
  endfunction
endclass
