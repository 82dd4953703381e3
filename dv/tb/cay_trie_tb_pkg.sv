// Label trie testbench images and reference

package cay_trie_tb_pkg;

  import cay_acl_pkg::*;

  localparam int unsigned RegionCount = 2;
  localparam int unsigned WordKeyStride = StageWords;

  // One referenced prefix with a label per epoch
  typedef struct packed {
    logic [AddrWidth-1:0] value;
    logic [7:0]           len;
    cay_label_t [1:0]     label;
  } prefix_t;

  localparam int unsigned SlotDataWords = (TrieSlotBits + 31) / 32;

  // One table write or read through the slot registers
  typedef struct packed {
    cay_slot_op_e             op;
    cay_table_e               table_id;
    logic                     epoch;
    logic [CmdIndexWidth-1:0] index;
    logic [TrieSlotBits-1:0]  data;
  } slot_op_t;

  // One entry visited by a walk
  typedef struct packed {
    logic [3:0]  stage;
    logic        leaf;
    logic [11:0] index;
  } visit_t;

  function automatic logic [127:0] random_addr();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic logic [TrieSlotBits-1:0] random_slot_data();
    logic [32*SlotDataWords-1:0] words;
    for (int unsigned w = 0; w < SlotDataWords; w++) words[32*w+:32] = $urandom();
    return TrieSlotBits'(words);
  endfunction

  function automatic logic [AddrWidth-1:0] prefix_mask(int unsigned len);
    if (len == 0) return '0;
    return ~((128'd1 << (128 - len)) - 128'd1);
  endfunction

  function automatic logic [7:0] addr_byte(logic [AddrWidth-1:0] addr, int unsigned i);
    return addr[AddrWidth-1-8*i-:8];
  endfunction

  function automatic int unsigned popcount_below(logic [ChunkBits-1:0] bits, int unsigned pos);
    int unsigned count = 0;
    for (int unsigned i = 0; i < pos; i++) count += int'(bits[i]);
    return count;
  endfunction

  function automatic cay_label_t random_label();
    cay_label_t label;
    label.len   = LabelLenWidth'($urandom_range(1, LabelWidth));
    label.label = LabelWidth'($urandom()) & ~((LabelWidth'(1) << (LabelWidth - label.len)) - 1);
    return label;
  endfunction

  // Plain longest-prefix match over a prefix list
  function automatic cay_label_t lpm(ref prefix_t set[$], input logic [AddrWidth-1:0] addr,
                                     input logic epoch, output int length);
    int best = -1;
    length = -1;
    foreach (set[i]) begin
      if (((addr ^ set[i].value) & prefix_mask(set[i].len)) == '0) begin
        if (best < 0 || set[i].len > set[best].len) best = i;
      end
    end
    if (best < 0) return '0;
    length = int'(set[best].len);
    return set[best].label[epoch];
  endfunction

  // Draw a prefix set with nesting, siblings, long shared paths and /0, /128
  function automatic void make_set(ref prefix_t set[$], input int unsigned count);
    logic [AddrWidth-1:0] anchors[$];
    logic [AddrWidth-1:0] value;
    int unsigned len;
    int unsigned tries;
    prefix_t p;
    set.delete();
    anchors.push_back(random_addr());
    for (int unsigned a = 1; a < 8; a++) begin
      int unsigned keep = $urandom_range(0, 120);
      value = random_addr();
      anchors.push_back((anchors[$urandom_range(0, a-1)] & prefix_mask(keep
                        )) | (value & ~prefix_mask(keep)));
    end
    if ($urandom_range(0, 1) == 1) begin
      p.value = '0;
      p.len = 0;
      p.label[0] = random_label();
      p.label[1] = random_label();
      set.push_back(p);
    end
    tries = 0;
    while (set.size() < count && tries < 50 * count) begin
      bit duplicate = 1'b0;
      tries++;
      value = anchors[$urandom_range(0, anchors.size()-1)];
      case ($urandom_range(
          0, 9
      ))
        0: len = 128;
        1: len = 8 * $urandom_range(1, 16);
        2: len = $urandom_range(1, 8);
        3: len = $urandom_range(120, 128);
        default: len = $urandom_range(1, 128);
      endcase
      // Branch off the anchor somewhere, or stay on it
      if ($urandom_range(0, 2) != 0) begin
        int unsigned branch = $urandom_range(0, 127);
        value = (value & prefix_mask(branch)) | (random_addr() & ~prefix_mask(branch));
      end else if ($urandom_range(0, 3) == 0 && len >= 8) begin
        // A twin that differs only in its last byte gives a skip node above it
        value[127-(len-1)] = !value[127-(len-1)];
      end
      value &= prefix_mask(len);
      foreach (set[i]) begin
        if (set[i].len == len && set[i].value == value) duplicate = 1'b1;
      end
      if (duplicate) continue;
      p.value = value;
      p.len = 8'(len);
      p.label[0] = random_label();
      p.label[1] = random_label();
      set.push_back(p);
    end
  endfunction

  // Shadow of what the host has written to one trie
  class trie_shadow;
    cay_table_e root_table;
    cay_table_e trie_table;
    cay_table_e result_table;
    cay_trie_root_t root[2];
    logic [TrieWordWidth-1:0] words[int];
    cay_trie_result_t results[int];

    function new(bit direction);
      root_table   = direction ? TableDstRoot : TableSrcRoot;
      trie_table   = direction ? TableDstTrie : TableSrcTrie;
      result_table = direction ? TableDstResult : TableSrcResult;
      clear_roots();
    endfunction

    function void clear_roots();
      root[0] = '0;
      root[1] = '0;
    endfunction

    function bit owns(cay_table_e table_id);
      return table_id == root_table || table_id == trie_table || table_id == result_table;
    endfunction

    // Apply a write at the moment its marker passes
    function void apply(slot_op_t op);
      if (op.op != SlotWrite) return;
      if (op.table_id == root_table) root[op.epoch] = op.data[TrieRootBits-1:0];
      else if (op.table_id == trie_table) words[int'(op.index)] = op.data[TrieWordWidth-1:0];
      else if (op.table_id == result_table) results[int'(op.index)] = op.data[TrieResultBits-1:0];
    endfunction

    // Expected read data, or zero for an entry never written
    function bit read_data(slot_op_t op, output logic [TrieReadBits-1:0] data);
      data = '0;
      if (op.table_id == root_table) begin
        data = TrieReadBits'(root[op.epoch]);
        return 1'b1;
      end
      if (op.table_id == trie_table && words.exists(int'(op.index))) begin
        data = TrieReadBits'(words[int'(op.index)]);
        return 1'b1;
      end
      if (op.table_id == result_table && results.exists(int'(op.index))) begin
        data = TrieReadBits'(results[int'(op.index)]);
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void retire(logic epoch);
      root[!epoch] = root[epoch];
    endfunction

    // Walk the image as the format defines it
    function bit walk(logic [AddrWidth-1:0] addr, logic epoch, output cay_label_t label,
                      output bit fault, output int result, ref visit_t path[$]);
      cay_trie_root_t r;
      cay_trie_node_t node;
      int unsigned stage;
      bit hit;
      int unsigned best;
      path.delete();
      label = '0;
      fault = 1'b0;
      result = -1;
      r = root[epoch];
      if (!r.valid) return 1'b1;
      hit   = r.zero_valid;
      best  = r.zero_result;
      node  = r.node;
      stage = 0;
      forever begin
        int unsigned depth = node.depth;
        int unsigned skip = node.skip;
        bit skip_ok = 1'b1;
        logic [7:0] key_byte;
        int unsigned quarter;
        cay_chunk_t chunk;
        int unsigned index;
        logic [TrieWordWidth-1:0] word;

        if (stage != 0 && (node.word_kind != WordNode || !node.valid[epoch])) begin
          fault = 1'b1;
          break;
        end

        for (int unsigned i = 0; i < SkipBytesMax && i < skip; i++) begin
          logic [7:0] expect_byte = (depth >= i + 1) ? addr_byte(addr, depth - 1 - i) : 8'd0;
          if (node.skip_bytes[8*i+:8] != expect_byte) skip_ok = 1'b0;
        end
        if (!skip_ok) break;

        key_byte = addr_byte(addr, depth);
        for (int j = 8; j >= 1; j--) begin
          int unsigned bit_index = (1 << j) - 2 + int'(key_byte >> (8 - j));
          if (node.internal[bit_index]) begin
            logic [ChunkBits-1:0] group;
            group = ChunkBits'({2'b00, node.internal} >> (64 * (bit_index / 64)));
            best = ResultIndexWidth'(node.result_base[bit_index/64]
                                     + ResultIndexWidth'(popcount_below(group, bit_index % 64)));
            hit = 1'b1;
            break;
          end
        end

        if (depth == StageCount - 1 || !node.external[key_byte]) break;
        quarter = key_byte / 64;
        chunk = node.chunk[quarter];
        index = LeafIndexWidth'(chunk.base + LeafIndexWidth
                                '(popcount_below(node.external[64*quarter+:64], key_byte % 64)));
        if (chunk.stage <= stage) break;
        stage = chunk.stage;

        if (chunk.kind == ChildNode) begin
          path.push_back({4'(stage), 1'b0, 12'(index)});
          if (!words.exists(int'(stage * WordKeyStride + index))) return 1'b0;
          node = words[int'(stage*WordKeyStride+index)];
        end else begin
          cay_trie_leaf_word_t leaf_word;
          cay_leaf_record_t record;
          logic [LeafBitsWidth-1:0] care;
          path.push_back({4'(stage), 1'b1, 12'(index)});
          if (!words.exists(int'(stage * WordKeyStride + index / 4))) return 1'b0;
          word = words[int'(stage*WordKeyStride+index/4)];
          leaf_word = word;
          record = leaf_word.record[index%4];
          if (leaf_word.word_kind != WordLeaf || !record.valid[epoch]) begin
            fault = 1'b1;
            break;
          end
          for (int unsigned i = 0; i < LeafBitsWidth; i++) care[i] = (i + record.length) >= 128;
          if (((addr[LeafBitsWidth-1:0] ^ record.bits) & care) == '0) begin
            hit  = 1'b1;
            best = record.result;
          end
          break;
        end
      end

      if (!hit) return 1'b1;
      result = int'(best);
      if (!results.exists(int'(best))) return 1'b0;
      if (results[int'(best)].valid[epoch]) begin
        label = results[int'(best)].half[epoch];
      end else begin
        fault = 1'b1;
      end
      return 1'b1;
    endfunction
  endclass

  // Work item of the image builder
  class build_job;
    bit is_leaf;
    int unsigned stage;
    int unsigned index;
    int unsigned covered;
    int unsigned members[$];
  endclass

  // Place a prefix set into roots, node words, leaf words and results
  class trie_builder;
    cay_table_e trie_table;
    cay_table_e result_table;
    logic [1:0] valid_mask;
    int unsigned region;
    prefix_t set[$];
    slot_op_t writes[$];
    cay_trie_root_t root;
    int unsigned node_cursor[StageCount];
    int unsigned node_limit[StageCount];
    int unsigned leaf_cursor[StageCount];
    int unsigned leaf_limit[StageCount];
    int unsigned result_cursor;
    int unsigned result_limit;
    logic [TrieWordWidth-1:0] leaf_words[int];
    int unsigned node_count;
    int unsigned leaf_count;
    int unsigned skip_count;
    int unsigned jump_count;
    int unsigned only_child_count;
    int unsigned depth15_count;
    bit failed;
    build_job jobs[$];

    function new(bit direction);
      trie_table   = direction ? TableDstTrie : TableSrcTrie;
      result_table = direction ? TableDstResult : TableSrcResult;
    endfunction

    function void add_result(int member, output int unsigned index);
      slot_op_t op;
      cay_trie_result_t entry;
      index = result_cursor;
      if (result_cursor >= result_limit) failed = 1'b1;
      result_cursor++;
      entry.valid = valid_mask;
      for (int e = 0; e < 2; e++) begin
        entry.half[e] = valid_mask[e] ? set[member].label[e] : cay_label_t'($urandom());
      end
      op = '0;
      op.op = SlotWrite;
      op.table_id = result_table;
      op.index = CmdIndexWidth'(index);
      op.data = TrieSlotBits'(entry);
      writes.push_back(op);
    endfunction

    function int unsigned levels(ref int unsigned members[$], input int unsigned covered);
      int unsigned longest = 0;
      foreach (members[i]) if (set[members[i]].len > longest) longest = set[members[i]].len;
      return ((longest + 7) / 8 > covered + 1) ? (longest + 7) / 8 - covered : 1;
    endfunction

    function void build_node(build_job job);
      cay_trie_node_t node;
      int unsigned skip_max;
      int unsigned skip;
      int unsigned depth;
      int internal_owner[InternalBits];
      int unsigned children[256][$];
      slot_op_t op;

      // Take a skip where every member shares the bytes and is long enough
      skip_max = 0;
      while (skip_max < SkipBytesMax && job.covered + skip_max + 1 < StageCount) begin
        bit ok = job.members.size() > 0;
        int unsigned next = job.covered + skip_max;
        foreach (job.members[i]) begin
          prefix_t p = set[job.members[i]];
          if (p.len <= 8 * (next + 1)) ok = 1'b0;
          if (addr_byte(p.value, next) != addr_byte(set[job.members[0]].value, next)) ok = 1'b0;
        end
        if (!ok) break;
        skip_max++;
      end
      skip  = (skip_max > 0 && $urandom_range(0, 2) != 0) ? $urandom_range(1, skip_max) : 0;
      depth = job.covered + skip;
      if (skip > 0) skip_count++;

      for (int w = 0; w < TrieWordWidth / 32; w++) node[32*w+:32] = $urandom();
      node.word_kind = WordNode;
      node.valid = valid_mask;
      node.depth = StageIndexWidth'(depth);
      node.skip = 4'(skip);
      for (int unsigned i = 0; i < skip; i++) begin
        node.skip_bytes[8*i+:8] = addr_byte(set[job.members[0]].value, depth - 1 - i);
      end
      node.internal = '0;
      node.external = '0;
      if (depth == StageCount - 1) depth15_count++;

      // Sort members into this node's strides and its children
      foreach (internal_owner[i]) internal_owner[i] = -1;
      foreach (job.members[i]) begin
        prefix_t p = set[job.members[i]];
        if (p.len <= 8 * depth + 8) begin
          int unsigned j = p.len - 8 * depth;
          int unsigned bit_index = (1 << j) - 2 + int'(addr_byte(p.value, depth) >> (8 - j));
          node.internal[bit_index]  = 1'b1;
          internal_owner[bit_index] = int'(job.members[i]);
        end else begin
          children[addr_byte(p.value, depth)].push_back(job.members[i]);
        end
      end

      // Results of each 64-bit group are contiguous
      for (int unsigned group = 0; group < ResultChunkCount; group++) begin
        bit first = 1'b1;
        for (int unsigned i = 64 * group; i < 64 * group + 64 && i < InternalBits; i++) begin
          if (internal_owner[i] >= 0) begin
            int unsigned index;
            add_result(internal_owner[i], index);
            if (first) node.result_base[group] = ResultIndexWidth'(index);
            first = 1'b0;
          end
        end
      end

      // Children of each quarter share a stage, a kind and a base
      for (int unsigned quarter = 0; quarter < ChunkCount; quarter++) begin
        int unsigned count = 0;
        bit all_single = 1'b1;
        int unsigned height = 1;
        int unsigned target;
        bit leaf;
        int unsigned base;
        for (int unsigned b = 64 * quarter; b < 64 * quarter + 64; b++) begin
          if (children[b].size() == 0) continue;
          count++;
          if (children[b].size() != 1) all_single = 1'b0;
          if (levels(children[b], depth + 1) > height) height = levels(children[b], depth + 1);
          node.external[b] = 1'b1;
        end
        if (count == 0) continue;
        if (job.members.size() == 1) only_child_count++;
        leaf = all_single && ($urandom_range(0, 9) < 7);
        if (leaf) begin
          target = $urandom_range(job.stage + 1, StageCount - 1);
        end else begin
          int unsigned last = StageCount - height;
          if (last <= job.stage) begin
            failed = 1'b1;
            return;
          end
          target = ($urandom_range(0, 1) == 0) ? job.stage + 1 :
              $urandom_range(job.stage + 1, last);
        end
        if (target > job.stage + 1) jump_count++;
        if (leaf) begin
          base = leaf_cursor[target];
          leaf_cursor[target] += count;
          if (leaf_cursor[target] > leaf_limit[target]) failed = 1'b1;
        end else begin
          base = node_cursor[target];
          node_cursor[target] += count;
          if (node_cursor[target] > node_limit[target]) failed = 1'b1;
        end
        node.chunk[quarter].stage = StageIndexWidth'(target);
        node.chunk[quarter].kind  = leaf ? ChildLeaf : ChildNode;
        node.chunk[quarter].base  = LeafIndexWidth'(base);
        for (int unsigned b = 64 * quarter; b < 64 * quarter + 64; b++) begin
          build_job child;
          if (children[b].size() == 0) continue;
          child = new();
          child.is_leaf = leaf;
          child.stage = target;
          child.index = base;
          child.covered = depth + 1;
          child.members = children[b];
          jobs.push_back(child);
          base++;
        end
      end

      node_count++;
      if (job.stage == 0) begin
        root.node = node;
      end else begin
        op = '0;
        op.op = SlotWrite;
        op.table_id = trie_table;
        op.index = CmdIndexWidth'(job.stage * StageWords + job.index);
        op.data = TrieSlotBits'(node);
        writes.push_back(op);
      end
    endfunction

    function void build_leaf(build_job job);
      int key = int'(job.stage * WordKeyStride + job.index / 4);
      cay_trie_leaf_word_t leaf_word;
      cay_leaf_record_t record;
      prefix_t p = set[job.members[0]];
      int unsigned index;
      logic [AddrWidth-1:0] noise = random_addr();
      if (!leaf_words.exists(key)) begin
        logic [TrieWordWidth-1:0] word;
        for (int w = 0; w < TrieWordWidth / 32; w++) word[32*w+:32] = $urandom();
        leaf_word = word;
        leaf_word.word_kind = WordLeaf;
        // Leave unused records invalid, because a stale parent can reach them
        foreach (leaf_word.record[r]) leaf_word.record[r].valid = '0;
        leaf_words[key] = leaf_word;
      end
      leaf_word = leaf_words[key];
      add_result(int'(job.members[0]), index);
      record.valid = valid_mask;
      record.length = p.len;
      record.result = ResultIndexWidth'(index);
      record.bits = LeafBitsWidth'((p.value & prefix_mask(p.len)) | (noise & ~prefix_mask(p.len)));
      leaf_word.record[job.index%4] = record;
      leaf_words[key] = leaf_word;
      leaf_count++;
    endfunction

    // Build into region 0 (low halves) or 1 (high halves) with the given valid bits
    function bit build(ref prefix_t source[$], input logic [1:0] mask, input int unsigned where);
      build_job top;
      int unsigned zero_index;
      set = source;
      valid_mask = mask;
      region = where;
      writes.delete();
      leaf_words.delete();
      jobs.delete();
      failed = 1'b0;
      node_count = 0;
      leaf_count = 0;
      skip_count = 0;
      jump_count = 0;
      only_child_count = 0;
      depth15_count = 0;
      for (int unsigned s = 0; s < StageCount; s++) begin
        int unsigned low = where * StageWords / RegionCount;
        int unsigned middle = low + StageWords / (2 * RegionCount);
        node_cursor[s] = low;
        node_limit[s]  = middle;
        leaf_cursor[s] = 4 * middle;
        leaf_limit[s]  = 4 * (low + StageWords / RegionCount);
      end
      result_cursor = where * ResultEntries / RegionCount;
      result_limit = result_cursor + ResultEntries / RegionCount;

      root = '0;
      for (int w = 0; w < TrieRootBits / 32; w++) root[32*w+:32] = $urandom();
      root.valid = 1'b1;
      root.zero_valid = 1'b0;

      top = new();
      top.stage = 0;
      top.covered = 0;
      foreach (set[i]) begin
        if (set[i].len == 0) begin
          add_result(int'(i), zero_index);
          root.zero_valid  = 1'b1;
          root.zero_result = ResultIndexWidth'(zero_index);
        end else begin
          top.members.push_back(i);
        end
      end
      jobs.push_back(top);

      while (jobs.size() > 0 && !failed) begin
        build_job job = jobs.pop_front();
        if (job.is_leaf) build_leaf(job);
        else build_node(job);
      end

      foreach (leaf_words[key]) begin
        slot_op_t op = '0;
        op.op = SlotWrite;
        op.table_id = trie_table;
        op.index = CmdIndexWidth'((key / WordKeyStride) * StageWords + key % WordKeyStride);
        op.data = TrieSlotBits'(leaf_words[key]);
        writes.push_back(op);
      end
      order_writes();
      return !failed;
    endfunction

    // Write results first, then leaf words, then nodes from the last built up.
    // A parent is then written after its children, so that a key walking an
    // image that is being written over never reaches an entry not yet written.
    function void order_writes();
      slot_op_t ordered[$];
      foreach (writes[i]) begin
        if (writes[i].table_id == result_table) ordered.push_back(writes[i]);
      end
      foreach (writes[i]) begin
        if (writes[i].table_id == trie_table && writes[i].data[TrieWordWidth-1] == WordLeaf)
          ordered.push_back(writes[i]);
      end
      for (int i = writes.size() - 1; i >= 0; i--) begin
        if (writes[i].table_id == trie_table && writes[i].data[TrieWordWidth-1] == WordNode)
          ordered.push_back(writes[i]);
      end
      writes = ordered;
    endfunction
  endclass

endpackage
