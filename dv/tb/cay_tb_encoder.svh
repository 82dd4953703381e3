// Hierarchical label encoder

typedef enum int {
  SchemeBasic     = 0,
  SchemeExclusive = 1,
  SchemeAdaptive  = 2
} cay_scheme_e;

class cay_label_encoder;
  int unsigned budget = cay_acl_pkg::LabelWidth;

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

    // Check labels are unique
    begin
      int owner[logic [31:0]];
      foreach (pfx[i]) begin
        logic [31:0] k = {7'(label_len[i]), 5'd0, label[i]};
        if (owner.exists(k)) begin
          reason = $sformatf("%s and %s share a label", prefix_string(pfx[owner[k]]),
                             prefix_string(pfx[i]));
          return 1'b0;
        end
        owner[k] = i;
      end
    end
    return 1'b1;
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
