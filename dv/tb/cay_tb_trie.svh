// Label trie image builder

function automatic logic [7:0] addr_byte(logic [127:0] addr, int unsigned d);
  return addr[127-8*d-:8];
endfunction

class cay_trie_sw_node;
  int unsigned depth;
  int unsigned skip;
  logic [127:0] path;
  logic [cay_acl_pkg::InternalBits-1:0] internal;
  int internal_prefix[int];
  logic [135:0] internal_key[int];
  logic [cay_acl_pkg::ExternalBits-1:0] external;
  cay_trie_sw_node child_node[256];
  int child_prefix[256];
  logic [135:0] leaf_key[int];
  int leaf_result[int];
  bit chunk_leaf[4];
  int unsigned height;

  // Placement
  int unsigned stage;
  int unsigned word;
  int unsigned chunk_stage[4];
  int unsigned chunk_base[4];
  int unsigned group_base[8];
  int unsigned result_start;

  // In-place update state
  bit dirty;
  bit chunk_dirty[4];
  bit group_dirty[8];
  int old_chunk_stage[4];
  int chunk_limit[4];
endclass

function automatic logic [63:0] group_bits(logic [cay_acl_pkg::InternalBits-1:0] internal, int k);
  return 64'(internal >> (64 * k));
endfunction

// Node identity across rebuilds
function automatic logic [135:0] node_id(cay_trie_sw_node n);
  return {4'(n.depth), 4'(n.skip), n.path & prefix_mask(8 * n.depth)};
endfunction

// Trie image of one direction
class cay_trie_image;
  logic [1023:0] word[int];
  bit [3:0] leaf_used[int];
  logic [135:0] result_key[int];
  int result_of[logic [135:0]];
  cay_acl_pkg::cay_trie_root_t root;
  cay_trie_sw_node top;
  int unsigned stage_words[cay_acl_pkg::StageCount];
  int unsigned node_words;
  int unsigned leaf_words;
  int unsigned leaf_records;

  function new();
    root = '0;
  endfunction

  // Word with valid bits
  function logic [1023:0] word_with_valid(int key, bit [1:0] valid);
    logic [1023:0] w = word[key];
    if (w[1023] == cay_acl_pkg::WordNode) begin
      w[1019:1018] = valid;
    end else begin
      for (int r = 0; r < 4; r++) if (leaf_used[key][r]) w[144*r+142+:2] = valid;
    end
    return w;
  endfunction
endclass

class cay_trie_builder;
  int unsigned words_per_stage = cay_acl_pkg::StageWords;
  int unsigned result_entries = cay_acl_pkg::ResultEntries;
  int unsigned first_stage = 1;
  int unsigned last_stage = cay_acl_pkg::StageCount - 1;

  cay_prefix_t pfx[$];
  bit word_taken[int];
  bit result_taken[int];
  int unsigned stage_free[cay_acl_pkg::StageCount];
  int unsigned stage_hint[cay_acl_pkg::StageCount];
  int open_leaf_word[cay_acl_pkg::StageCount];
  int unsigned open_leaf_fill[cay_acl_pkg::StageCount];
  int unsigned result_hint;
  int unsigned reserve = 0;
  string reason;

  // Build one node
  function cay_trie_sw_node build_node(int members[$], int unsigned depth, int unsigned skip,
                                       logic [127:0] path);
    cay_trie_sw_node n = new();
    int groups[int][$];

    n.depth = depth;
    n.skip = skip;
    n.path = path & prefix_mask(8 * depth);
    n.internal = '0;
    n.external = '0;
    n.height = 0;
    for (int b = 0; b < 256; b++) begin
      n.child_node[b] = null;
      n.child_prefix[b] = -1;
    end

    // Split members
    foreach (members[m]) begin
      int p = members[m];
      int unsigned len = pfx[p].len;
      logic [7:0] b = addr_byte(pfx[p].addr, depth);
      if (len <= 8 * depth + 8) begin
        int unsigned j = len - 8 * depth;
        int unsigned bit_index = (1 << j) - 2 + (int'(b) >> (8 - j));
        n.internal[bit_index] = 1'b1;
        n.internal_prefix[bit_index] = p;
        n.internal_key[bit_index] = prefix_key(pfx[p]);
      end else begin
        groups[int'(b)].push_back(p);
      end
    end

    // Choose chunk kinds. A chunk has one kind, so a single prefix that shares a chunk with a
    // deeper subtree is held in a node of its own, reached through skip bytes.
    for (int c = 0; c < 4; c++) begin
      n.chunk_leaf[c] = 1'b1;
      for (int b = 64 * c; b < 64 * c + 64; b++) begin
        if (groups.exists(b) && groups[b].size() > 1) n.chunk_leaf[c] = 1'b0;
      end
    end

    foreach (groups[b]) begin
      n.external[b] = 1'b1;
      if (n.chunk_leaf[b/64]) begin
        n.child_prefix[b] = groups[b][0];
        n.leaf_key[b] = prefix_key(pfx[groups[b][0]]);
      end else begin
        int unsigned child_depth = depth + 1;
        int unsigned child_skip = 0;
        cay_trie_sw_node child;

        // Extend the skip
        int group[$] = groups[b];
        forever begin
          bit shared = 1'b1;
          if (child_depth >= 15 || child_skip >= cay_acl_pkg::SkipBytesMax) break;
          foreach (group[m]) begin
            int p = group[m];
            if (pfx[p].len <= 8 * child_depth + 8) shared = 1'b0;
            if (addr_byte(pfx[p].addr, child_depth) != addr_byte(pfx[group[0]].addr, child_depth))
              shared = 1'b0;
          end
          if (!shared) break;
          child_depth++;
          child_skip++;
        end
        child = build_node(groups[b], child_depth, child_skip, pfx[groups[b][0]].addr);
        n.child_node[b] = child;
        if (child.height + 1 > n.height) n.height = child.height + 1;
      end
    end
    if (groups.size() != 0 && n.height == 0) n.height = 1;
    return n;
  endfunction

  // Take a run of free words
  function int take_words(int unsigned stage, int unsigned count);
    int unsigned run = 0;
    if (stage_free[stage] < count + reserve) return -1;
    for (int unsigned w = stage_hint[stage]; w < words_per_stage; w++) begin
      if (word_taken.exists(int'(stage * 1024 + w))) begin
        run = 0;
        continue;
      end
      run++;
      if (run == count) begin
        int unsigned start = w + 1 - count;
        for (int unsigned k = start; k <= w; k++) word_taken[int'(stage*1024+k)] = 1'b1;
        stage_free[stage] -= count;
        if (start == stage_hint[stage]) stage_hint[stage] = w + 1;
        return int'(start);
      end
    end
    return -1;
  endfunction

  // Take contiguous leaf records
  function int take_records(int unsigned stage, int unsigned count, ref cay_trie_image img);
    int open = open_leaf_word[stage];
    if (open >= 0 && open_leaf_fill[stage] < 4) begin
      int unsigned room = 4 - open_leaf_fill[stage];
      int unsigned extra = (count > room) ? (count - room + 3) / 4 : 0;
      bit ok = (open + int'(extra) < int'(words_per_stage));
      for (int k = 1; k <= int'(extra) && ok; k++) begin
        if (word_taken.exists(int'(stage * 1024) + open + k)) ok = 1'b0;
      end
      if (ok && stage_free[stage] >= extra + reserve) begin
        int unsigned base = 4 * open + open_leaf_fill[stage];
        for (int k = 1; k <= int'(extra); k++) begin
          word_taken[int'(stage*1024)+open+k] = 1'b1;
          new_leaf_word(img, stage, open + k);
        end
        stage_free[stage] -= extra;
        mark_records(img, stage, base, count);
        return int'(base);
      end
    end
    begin
      int w = take_words(stage, (count + 3) / 4);
      if (w < 0) return -1;
      for (int k = 0; k < int'((count + 3) / 4); k++) new_leaf_word(img, stage, w + k);
      mark_records(img, stage, 4 * w, count);
      return 4 * w;
    end
  endfunction

  function void new_leaf_word(ref cay_trie_image img, input int unsigned stage, input int word);
    int key = int'(stage * 1024) + word;
    logic [1023:0] w = '0;
    w[1023] = cay_acl_pkg::WordLeaf;
    img.word[key] = w;
    img.leaf_used[key] = '0;
    img.leaf_words++;
  endfunction

  function void mark_records(ref cay_trie_image img, input int unsigned stage,
                             input int unsigned base, input int unsigned count);
    int unsigned last = base + count - 1;
    for (int unsigned r = base; r <= last; r++) begin
      img.leaf_used[int'(stage*1024+r/4)][r%4] = 1'b1;
    end
    open_leaf_word[stage] = int'(last / 4);
    open_leaf_fill[stage] = last % 4 + 1;
    img.leaf_records += count;
  endfunction

  function int take_results(int unsigned count);
    int unsigned run = 0;
    for (int unsigned r = result_hint; r < result_entries; r++) begin
      if (result_taken.exists(int'(r))) begin
        run = 0;
        continue;
      end
      run++;
      if (run == count) begin
        int unsigned start = r + 1 - count;
        for (int unsigned k = start; k <= r; k++) result_taken[int'(k)] = 1'b1;
        if (start == result_hint) result_hint = r + 1;
        return int'(start);
      end
    end
    return -1;
  endfunction

  // Place a node's results
  function bit place_results(cay_trie_sw_node n, ref cay_trie_image img);
    int unsigned count = $countones(n.internal);
    int start;
    int unsigned rank = 0;
    n.result_start = 0;
    foreach (n.group_base[k]) n.group_base[k] = 0;
    if (count == 0) return 1'b1;
    start = take_results(count);
    if (start < 0) begin
      reason = "result table full";
      return 1'b0;
    end
    n.result_start = start;
    for (int i = 0; i < int'(cay_acl_pkg::InternalBits); i++) begin
      if (i % 64 == 0) n.group_base[i/64] = start + rank;
      if (n.internal[i]) begin
        logic [135:0] k = n.internal_key[i];
        img.result_key[start+int'(rank)] = k;
        img.result_of[k] = start + int'(rank);
        rank++;
      end
    end
    return 1'b1;
  endfunction

  // Place children wave by wave
  function bit place_children(cay_trie_sw_node wave[$], ref cay_trie_image img);
    while (wave.size() != 0) begin
      cay_trie_sw_node next_wave[$];
      cay_trie_sw_node owner[$];
      int chunk_of[$];
      int unsigned order_height[$];

      // Place tallest blocks first
      foreach (wave[i]) begin
        for (int c = 0; c < 4; c++) begin
          if (wave[i].external[64*c+:64] != '0) begin
            int unsigned h = 0;
            for (int b = 64 * c; b < 64 * c + 64; b++) begin
              if (wave[i].child_node[b] != null && wave[i].child_node[b].height > h)
                h = wave[i].child_node[b].height;
            end
            owner.push_back(wave[i]);
            chunk_of.push_back(c);
            order_height.push_back(h);
          end
        end
      end

      for (int h = 15; h >= 0; h--) begin
        foreach (owner[i]) begin
          cay_trie_sw_node n;
          int c;
          int unsigned count;
          bit placed = 1'b0;
          if (order_height[i] != h) continue;
          n = owner[i];
          c = chunk_of[i];
          count = $countones(n.external[64*c+:64]);
          for (int unsigned s = n.stage + 1; s + h <= last_stage && !placed; s++) begin
            int base;
            if (s < first_stage) continue;
            base = n.chunk_leaf[c] ? take_records(s, count, img) : take_words(s, count);
            if (base >= 0) begin
              placed = 1'b1;
              n.chunk_stage[c] = s;
              n.chunk_base[c] = base;
            end
          end
          if (!placed) begin
            reason = $sformatf("no stage after %0d has room for %0d %s of the node at depth %0d",
                               n.stage, count, text_if(n.chunk_leaf[c], "leaf records", "nodes"), n.depth);
            return 1'b0;
          end

          // Number children by rank
          begin
            int unsigned rank = 0;
            for (int b = 64 * c; b < 64 * c + 64; b++) begin
              if (!n.external[b]) continue;
              if (n.chunk_leaf[c]) begin
                int r = place_leaf(n.chunk_stage[c], n.chunk_base[c] + rank, n.child_prefix[b], img);
                if (r < 0) return 1'b0;
                n.leaf_result[b] = r;
              end else begin
                n.child_node[b].stage = n.chunk_stage[c];
                n.child_node[b].word = n.chunk_base[c] + rank;
                img.node_words++;
                next_wave.push_back(n.child_node[b]);
              end
              rank++;
            end
          end
        end
      end

      // Finish this wave's nodes
      foreach (wave[i]) begin
        if (!place_results(wave[i], img)) return 1'b0;
        if (wave[i].stage != 0) img.word[int'(wave[i].stage*1024+wave[i].word)] = node_word(wave[i]);
      end
      wave = next_wave;
    end
    return 1'b1;
  endfunction

  function int place_leaf(int unsigned stage, int unsigned record, int p, ref cay_trie_image img);
    int key = int'(stage * 1024 + record / 4);
    int r;
    cay_acl_pkg::cay_leaf_record_t rec;
    logic [135:0] k = prefix_key(pfx[p]);
    logic [1023:0] w;
    r = take_results(1);
    if (r < 0) begin
      reason = "result table full";
      return -1;
    end
    img.result_key[r] = k;
    img.result_of[k] = r;
    rec.valid = '0;
    rec.length = 8'(pfx[p].len);
    rec.result = cay_acl_pkg::ResultIndexWidth'(r);
    rec.bits = pfx[p].addr[119:0];
    w = img.word[key];
    w[144*(record%4)+:144] = rec;
    img.word[key] = w;
    return r;
  endfunction

  function logic [1023:0] node_word(cay_trie_sw_node n);
    cay_acl_pkg::cay_trie_node_t w;
    w = '0;
    w.word_kind = cay_acl_pkg::WordNode;
    w.depth = 4'(n.depth);
    w.skip = 4'(n.skip);
    for (int i = 0; i < int'(n.skip); i++) w.skip_bytes[8*i+:8] = addr_byte(n.path, n.depth - 1 - i);
    for (int c = 0; c < 4; c++) begin
      if (n.external[64*c+:64] == '0) continue;
      w.chunk[c].stage = 4'(n.chunk_stage[c]);
      w.chunk[c].kind = n.chunk_leaf[c] ? cay_acl_pkg::ChildLeaf : cay_acl_pkg::ChildNode;
      w.chunk[c].base = cay_acl_pkg::LeafIndexWidth'(n.chunk_base[c]);
    end
    for (int k = 0; k < 8; k++) w.result_base[k] = cay_acl_pkg::ResultIndexWidth'(n.group_base[k]);
    w.external = n.external;
    w.internal = n.internal;
    return w;
  endfunction

  // Build into free places
  function bit build(cay_prefix_t prefixes[$], bit zero_referenced, bit busy_words[int],
                     bit busy_results[int], output cay_trie_image img);
    int members[$];
    cay_trie_sw_node root;
    cay_trie_sw_node wave[$];

    img = new();
    reason = "";
    pfx.delete();
    foreach (prefixes[i]) if (prefixes[i].len != 0) pfx.push_back(prefixes[i]);
    foreach (pfx[i]) members.push_back(i);
    word_taken = busy_words;
    result_taken = busy_results;
    result_hint = 0;
    for (int s = 0; s < int'(cay_acl_pkg::StageCount); s++) begin
      stage_free[s] = words_per_stage;
      stage_hint[s] = 0;
      open_leaf_word[s] = -1;
      open_leaf_fill[s] = 0;
    end
    foreach (busy_words[k]) stage_free[k/1024]--;

    root = build_node(members, 0, 0, '0);
    root.stage = 0;
    root.word = 0;
    if (root.height > last_stage) begin
      reason = "prefix nesting needs more stages than the trie has";
      return 1'b0;
    end
    wave.push_back(root);
    if (!place_children(wave, img)) return 1'b0;

    // Root and /0 flag
    img.top = root;
    img.root = '0;
    img.root.node = root_word(root);
    img.root.valid = (pfx.size() != 0) || zero_referenced;
    if (zero_referenced) begin
      int r = take_results(1);
      logic [135:0] k = prefix_key(make_prefix('0, 0));
      if (r < 0) begin
        reason = "result table full";
        return 1'b0;
      end
      img.root.zero_valid = 1'b1;
      img.root.zero_result = cay_acl_pkg::ResultIndexWidth'(r);
      img.result_key[r] = k;
      img.result_of[k] = r;
    end

    foreach (img.word[k]) img.stage_words[k/1024]++;
    return 1'b1;
  endfunction

  function cay_acl_pkg::cay_trie_node_t root_word(cay_trie_sw_node root);
    return node_word(root);
  endfunction

  // In-place update state
  int unsigned max_attempts = 4000;
  int unsigned attempts;
  int claim_log[$];
  cay_trie_sw_node old_nodes[logic [135:0]];
  int old_leaf_result[logic [135:0]];

  function void index_old(cay_trie_sw_node n);
    old_nodes[node_id(n)] = n;
    foreach (n.leaf_result[b]) old_leaf_result[n.leaf_key[b]] = n.leaf_result[b];
    for (int b = 0; b < 256; b++) if (n.child_node[b] != null) index_old(n.child_node[b]);
  endfunction

  // Match the new tree against the old one and keep what is unchanged. A node is clean when its
  // word would be the same, so it can stay where it is or be copied as it is.
  function bit transfer(cay_trie_sw_node n, cay_trie_sw_node o);
    bit clean = (o != null);
    for (int c = 0; c < 4; c++) begin
      bit reuse;
      n.chunk_dirty[c] = 1'b0;
      n.old_chunk_stage[c] = -1;
      if (o != null) begin
        if (o.external[64*c+:64] != '0) n.old_chunk_stage[c] = int'(o.chunk_stage[c]);
      end
      if (n.external[64*c+:64] == '0) begin
        n.chunk_stage[c] = 0;
        n.chunk_base[c] = 0;
        if (n.old_chunk_stage[c] >= 0) clean = 1'b0;
        continue;
      end
      // Guard every use of o, because the simulator may evaluate both sides of &&
      reuse = 1'b0;
      if (o != null) begin
        reuse = o.external[64*c+:64] == n.external[64*c+:64] && o.chunk_leaf[c] == n.chunk_leaf[c];
      end
      for (int b = 64 * c; b < 64 * c + 64; b++) begin
        if (!n.external[b]) continue;
        if (n.chunk_leaf[c]) begin
          n.leaf_result[b] = -1;
          if (old_leaf_result.exists(n.leaf_key[b])) n.leaf_result[b] = old_leaf_result[n.leaf_key[b]];
          if (reuse) begin
            if (o.leaf_key[b] != n.leaf_key[b]) reuse = 1'b0;
          end
        end else begin
          logic [135:0] id = node_id(n.child_node[b]);
          cay_trie_sw_node x = null;
          bit child_clean;
          if (old_nodes.exists(id)) x = old_nodes[id];
          child_clean = transfer(n.child_node[b], x);
          if (!child_clean) reuse = 1'b0;
          if (reuse) begin
            if (o.child_node[b] != x) reuse = 1'b0;
          end
        end
      end
      if (reuse) begin
        n.chunk_stage[c] = o.chunk_stage[c];
        n.chunk_base[c] = o.chunk_base[c];
        for (int b = 64 * c; b < 64 * c + 64; b++) begin
          if (n.child_node[b] == null) continue;
          n.child_node[b].stage = o.child_node[b].stage;
          n.child_node[b].word = o.child_node[b].word;
        end
      end else begin
        n.chunk_dirty[c] = 1'b1;
        clean = 1'b0;
      end
    end
    for (int k = 0; k < 8; k++) begin
      bit same = 1'b0;
      n.group_dirty[k] = 1'b0;
      if (o != null) same = group_bits(o.internal, k) == group_bits(n.internal, k);
      if (same) begin
        n.group_base[k] = o.group_base[k];
      end else begin
        n.group_base[k] = 0;
        n.group_dirty[k] = (group_bits(n.internal, k) != '0);
        clean = 1'b0;
      end
    end
    n.dirty = !clean;
    return clean;
  endfunction

  // Copy a kept child block that would sit too close below a node that moved down. This happens
  // when a new node splits a skip chain and pushes a subtree one level deeper.
  function void fix_depth(cay_trie_sw_node n, int unsigned lowest);
    for (int c = 0; c < 4; c++) begin
      if (n.external[64*c+:64] == '0) continue;
      if (!n.chunk_dirty[c] && n.chunk_stage[c] <= lowest) begin
        n.chunk_dirty[c] = 1'b1;
        n.dirty = 1'b1;
      end
      if (!n.chunk_dirty[c] || n.chunk_leaf[c]) continue;
      for (int b = 64 * c; b < 64 * c + 64; b++) if (n.external[b]) fix_depth(n.child_node[b], lowest + 1);
    end
  endfunction

  // Highest stage a node's word may use, from the stages of its children
  function int node_limit(cay_trie_sw_node n);
    int limit = int'(last_stage);
    for (int c = 0; c < 4; c++) begin
      if (n.external[64*c+:64] == '0) continue;
      if (n.chunk_dirty[c]) begin
        int block = int'(last_stage);
        if (!n.chunk_leaf[c]) begin
          for (int b = 64 * c; b < 64 * c + 64; b++) begin
            if (n.external[b]) begin
              int l = node_limit(n.child_node[b]);
              if (l < block) block = l;
            end
          end
        end
        n.chunk_limit[c] = block;
        if (block - 1 < limit) limit = block - 1;
      end else if (int'(n.chunk_stage[c]) - 1 < limit) begin
        limit = int'(n.chunk_stage[c]) - 1;
      end
    end
    return limit;
  endfunction

  // Smallest free run that fits
  function int find_run(int unsigned stage, int unsigned count, output int unsigned longest);
    int best = -1;
    int unsigned best_len = 0;
    int unsigned run = 0;
    longest = 0;
    for (int unsigned w = 0; w <= words_per_stage; w++) begin
      if (w < words_per_stage && !word_taken.exists(int'(stage * 1024 + w))) begin
        run++;
        continue;
      end
      if (run > longest) longest = run;
      if (run >= count && (best < 0 || run < best_len)) begin
        best = int'(w - run);
        best_len = run;
      end
      run = 0;
    end
    return best;
  endfunction

  function void claim(int unsigned stage, int unsigned start, int unsigned count);
    for (int unsigned k = start; k < start + count; k++) begin
      word_taken[int'(stage*1024+k)] = 1'b1;
      claim_log.push_back(int'(stage * 1024 + k));
    end
    stage_free[stage] -= count;
  endfunction

  function void release_to(int unsigned mark);
    while (claim_log.size() > mark) begin
      int key = claim_log.pop_back();
      word_taken.delete(key);
      stage_free[key/1024]++;
    end
  endfunction

  function bit place_dirty(cay_trie_sw_node n);
    for (int c = 0; c < 4; c++) if (n.chunk_dirty[c] && !place_block(n, c)) return 1'b0;
    return 1'b1;
  endfunction

  // Place one changed child block, then the changed blocks below it
  function bit place_block(cay_trie_sw_node n, int c);
    int unsigned count = $countones(n.external[64*c+:64]);
    int unsigned words = n.chunk_leaf[c] ? (count + 3) / 4 : count;
    int lo = int'(n.stage) + 1;
    int hi = n.chunk_limit[c];
    int order[$];
    int unsigned mark = claim_log.size();
    string room = "";
    string what;

    what = $sformatf("%0d %s below the node at depth %0d", count,
                     text_if(n.chunk_leaf[c], "leaf records", "nodes"), n.depth);
    if (lo < int'(first_stage)) lo = int'(first_stage);
    if (lo > hi) begin
      if (reason == "")
        reason = $sformatf("the %s need a stage after %0d and before %0d", what, n.stage, hi + 1);
      return 1'b0;
    end

    // Try the old stage first, then the emptiest
    if (n.old_chunk_stage[c] >= lo && n.old_chunk_stage[c] <= hi) order.push_back(n.old_chunk_stage[c]);
    for (int s = lo; s <= hi; s++) begin
      int at = order.size();
      if (s == n.old_chunk_stage[c]) continue;
      for (int i = (n.old_chunk_stage[c] >= lo && n.old_chunk_stage[c] <= hi); i < order.size(); i++) begin
        if (stage_free[s] > stage_free[order[i]]) begin
          at = i;
          break;
        end
      end
      order.insert(at, s);
    end

    foreach (order[i]) begin
      int s = order[i];
      int base;
      int unsigned longest;
      int unsigned rank = 0;
      bit ok = 1'b1;
      if (attempts >= max_attempts) break;
      attempts++;
      base = find_run(s, words, longest);
      room = {room, $sformatf(" %0d:%0d/%0d", s, stage_free[s], longest)};
      if (base < 0) continue;
      claim(s, base, words);
      n.chunk_stage[c] = s;
      n.chunk_base[c] = n.chunk_leaf[c] ? 4 * base : base;
      for (int b = 64 * c; b < 64 * c + 64; b++) begin
        if (!n.external[b]) continue;
        if (!n.chunk_leaf[c]) begin
          n.child_node[b].stage = s;
          n.child_node[b].word = base + rank;
        end
        rank++;
      end
      for (int b = 64 * c; b < 64 * c + 64 && ok; b++) begin
        if (n.external[b] && !n.chunk_leaf[c] && n.child_node[b].dirty)
          ok = place_dirty(n.child_node[b]);
      end
      if (ok) return 1'b1;
      release_to(mark);
    end
    if (reason == "")
      reason = $sformatf(
          "no stage from %0d to %0d has %0d contiguous free words for the %s (stage:free/largest run%s)",
          lo, hi, words, what, room);
    return 1'b0;
  endfunction

  // Allocate results of changed groups and new leaves
  function bit place_new_results(cay_trie_sw_node n);
    for (int k = 0; k < 8; k++) begin
      if (n.group_dirty[k]) begin
        int start = take_results($countones(group_bits(n.internal, k)));
        if (start < 0) begin
          reason = "result table full";
          return 1'b0;
        end
        n.group_base[k] = start;
      end
    end
    for (int c = 0; c < 4; c++) begin
      if (!n.chunk_dirty[c]) continue;
      for (int b = 64 * c; b < 64 * c + 64; b++) begin
        if (!n.external[b]) continue;
        if (n.chunk_leaf[c]) begin
          if (n.leaf_result[b] < 0) begin
            n.leaf_result[b] = take_results(1);
            if (n.leaf_result[b] < 0) begin
              reason = "result table full";
              return 1'b0;
            end
          end
        end else if (n.child_node[b].dirty && !place_new_results(n.child_node[b])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Image words and results from a placed tree
  function void emit_node(cay_trie_sw_node n, ref cay_trie_image img);
    for (int c = 0; c < 4; c++) begin
      int unsigned rank = 0;
      for (int b = 64 * c; b < 64 * c + 64; b++) begin
        if (!n.external[b]) continue;
        if (n.chunk_leaf[c]) begin
          int unsigned record = n.chunk_base[c] + rank;
          int key = int'(n.chunk_stage[c] * 1024 + record / 4);
          cay_prefix_t p = prefix_from_key(n.leaf_key[b]);
          cay_acl_pkg::cay_leaf_record_t rec;
          logic [1023:0] w;
          if (!img.word.exists(key)) new_leaf_word(img, n.chunk_stage[c], record / 4);
          rec.valid = '0;
          rec.length = 8'(p.len);
          rec.result = cay_acl_pkg::ResultIndexWidth'(n.leaf_result[b]);
          rec.bits = p.addr[119:0];
          w = img.word[key];
          w[144*(record%4)+:144] = rec;
          img.word[key] = w;
          img.leaf_used[key][record%4] = 1'b1;
          img.leaf_records++;
          img.result_key[n.leaf_result[b]] = n.leaf_key[b];
          img.result_of[n.leaf_key[b]] = n.leaf_result[b];
        end else begin
          cay_trie_sw_node x = n.child_node[b];
          emit_node(x, img);
          img.word[int'(x.stage*1024+x.word)] = node_word(x);
          img.node_words++;
        end
        rank++;
      end
    end
    for (int k = 0; k < 8; k++) begin
      int unsigned rank = 0;
      for (int i = 64 * k; i < 64 * k + 64 && i < int'(cay_acl_pkg::InternalBits); i++) begin
        if (!n.internal[i]) continue;
        img.result_key[int'(n.group_base[k]+rank)] = n.internal_key[i];
        img.result_of[n.internal_key[i]] = int'(n.group_base[k] + rank);
        rank++;
      end
    end
  endfunction

  // Change a placed trie in place
  function bit update(cay_trie_image old, cay_prefix_t prefixes[$], bit zero_referenced,
                      output cay_trie_image img);
    int members[$];
    cay_trie_sw_node root;

    img = new();
    reason = "";
    pfx.delete();
    foreach (prefixes[i]) if (prefixes[i].len != 0) pfx.push_back(prefixes[i]);
    foreach (pfx[i]) members.push_back(i);

    // Free places are those the current epoch does not use
    old_nodes.delete();
    old_leaf_result.delete();
    index_old(old.top);
    word_taken.delete();
    foreach (old.word[k]) word_taken[k] = 1'b1;
    for (int s = 0; s < int'(cay_acl_pkg::StageCount); s++) stage_free[s] = words_per_stage;
    foreach (old.word[k]) stage_free[k/1024]--;
    claim_log.delete();
    attempts = 0;
    result_taken.delete();
    foreach (old.result_key[r]) result_taken[r] = 1'b1;
    result_hint = 0;

    root = build_node(members, 0, 0, '0);
    root.stage = 0;
    root.word = 0;
    if (root.height > last_stage) begin
      reason = "prefix nesting needs more stages than the trie has";
      return 1'b0;
    end
    void'(transfer(root, old.top));
    fix_depth(root, 0);
    void'(node_limit(root));
    if (!place_dirty(root)) begin
      if (reason == "") reason = $sformatf("placement search stopped after %0d attempts", attempts);
      return 1'b0;
    end
    reason = "";
    if (!place_new_results(root)) return 1'b0;

    // Root and /0 flag
    img.top = root;
    emit_node(root, img);
    img.root = '0;
    img.root.node = root_word(root);
    img.root.valid = (pfx.size() != 0) || zero_referenced;
    if (zero_referenced) begin
      int r = old.root.zero_valid ? int'(old.root.zero_result) : take_results(1);
      logic [135:0] k = prefix_key(make_prefix('0, 0));
      if (r < 0) begin
        reason = "result table full";
        return 1'b0;
      end
      img.root.zero_valid = 1'b1;
      img.root.zero_result = cay_acl_pkg::ResultIndexWidth'(r);
      img.result_key[r] = k;
      img.result_of[k] = r;
    end
    foreach (img.word[k]) img.stage_words[k/1024]++;
    return 1'b1;
  endfunction
endclass
