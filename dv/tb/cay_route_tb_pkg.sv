// Route lookup testbench models

package cay_route_tb_pkg;
  import cay_route_pkg::*;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [UpperWordBits-1:0] image_t;
  typedef logic [LengthWidth+AddrWidth-1:0] route_key_t;
  typedef logic [LevelCodeWidth+LengthWidth+AddrWidth-1:0] bucket_key_t;
  typedef logic [NextHopWidth-1:0] hop_t;

  // Levels are numbered 1 to 4, the route level last
  localparam int unsigned LevelRoute = 4;
  localparam int unsigned NotPivot = 5;
  localparam int unsigned SuffixReach = SuffixWidth;

  typedef struct packed {
    cay_route_status_e status;
    hop_t next_hop;
    logic [LengthWidth-1:0] length;
  } answer_t;

  typedef struct {
    addr_t prefix;
    int unsigned length;
    hop_t next_hop;
  } route_t;

  typedef enum int {
    OpBucket,
    OpVrf
  } write_kind_e;

  // Order of the in-place default rewrites
  typedef enum int {
    OrderAscending,
    OrderDescending,
    OrderRandom
  } write_order_e;

  // One write of a change plan
  typedef struct {
    write_kind_e kind;
    int unsigned level;
    int unsigned index;
    image_t image;
    int unsigned vrf;
    bit valid;
  } write_op_t;

  // Address helpers
  function automatic addr_t prefix_mask(int unsigned length);
    if (length == 0) return '0;
    return ~addr_t'(0) << (AddrWidth - length);
  endfunction

  function automatic addr_t mask_addr(addr_t addr, int unsigned length);
    return addr & prefix_mask(length);
  endfunction

  function automatic bit addr_bit(addr_t addr, int unsigned position);
    return addr[AddrWidth-1-position];
  endfunction

  function automatic route_key_t route_key(addr_t prefix, int unsigned length);
    return {length[LengthWidth-1:0], mask_addr(prefix, length)};
  endfunction

  function automatic bucket_key_t bucket_key(int unsigned level, addr_t prefix, int unsigned pivot);
    logic [LevelCodeWidth-1:0] code;
    code = LevelCodeWidth'(level - 1);
    return {code, pivot[LengthWidth-1:0], mask_addr(prefix, pivot)};
  endfunction

  // Address bits P to P+63, zero past bit 127
  function automatic logic [SuffixWidth-1:0] window_of(addr_t addr, int unsigned pivot);
    addr_t shifted;
    if (pivot >= AddrWidth) return '0;
    shifted = addr << pivot;
    return shifted[AddrWidth-1-:SuffixWidth];
  endfunction

  function automatic int unsigned common_length(addr_t a, addr_t b, int unsigned limit);
    addr_t diff;
    diff = a ^ b;
    for (int unsigned i = 0; i < limit; i++) if (diff[AddrWidth-1-i]) return i;
    return limit;
  endfunction

  function automatic int unsigned level_entries(int unsigned level);
    return level == LevelRoute ? RouteEntries : UpperEntries;
  endfunction

  function automatic int unsigned level_word_bits(int unsigned level);
    return level == LevelRoute ? RouteWordBits : UpperWordBits;
  endfunction

  function automatic int unsigned level_count(int unsigned level);
    return level_buckets(LevelCodeWidth'(level - 1));
  endfunction

  // Even parity over each 128-bit group below the parity bits
  function automatic image_t with_parity(image_t image, int unsigned level);
    int unsigned bits;
    int unsigned groups;
    image_t result;
    bits   = level_word_bits(level);
    groups = bits / ParityGroupBits;
    result = '0;
    for (int unsigned i = 0; i < bits - groups; i++) result[i] = image[i];
    if (level != LevelRoute) result[88*UpperEntries+8+:8] = '0;
    for (int unsigned g = 0; g < groups; g++) begin
      logic p;
      p = 1'b0;
      for (int unsigned i = 0; i < ParityGroupBits; i++)
      if (g * ParityGroupBits + i < bits - groups) p ^= result[g*ParityGroupBits+i];
      result[bits-groups+g] = p;
    end
    return result;
  endfunction

  function automatic logic [VrfEntryBits-1:0] vrf_word(bit valid, int unsigned level,
                                                       int unsigned index);
    cay_route_vrf_entry_t entry;
    entry.valid  = valid;
    entry.level  = valid ? LevelCodeWidth'(level - 1) : '0;
    entry.index  = valid ? BucketIndexWidth'(index) : '0;
    entry.parity = 1'b0;
    entry.parity = ^entry;
    return entry;
  endfunction

  // Match of one stored entry against a key, as the levels compare
  function automatic bit entry_matches(addr_t addr, int unsigned pivot,
                                       logic [EntryBits-1:0] entry);
    cay_route_entry_t fields;
    int unsigned length;
    int unsigned span;
    logic [SuffixWidth-1:0] window;
    fields = entry;
    length = fields.length;
    if (length == EmptyLength) return 1'b0;
    if (length <= pivot) return 1'b1;
    span = length - pivot;
    if (span > SuffixWidth) span = SuffixWidth;
    window = window_of(addr, pivot);
    for (int unsigned i = 0; i < span; i++)
    if (window[SuffixWidth-1-i] != fields.suffix[SuffixWidth-1-i]) return 1'b0;
    return 1'b1;
  endfunction

  // Raw routes of one VRF, one map keyed by length and masked address
  class cay_route_table;
    hop_t routes[route_key_t];
    int unsigned per_length[AddrWidth+1];

    function void add(addr_t prefix, int unsigned length, hop_t next_hop);
      route_key_t key;
      key = route_key(prefix, length);
      if (!routes.exists(key)) per_length[length]++;
      routes[key] = next_hop;
    endfunction

    function void remove(addr_t prefix, int unsigned length);
      route_key_t key;
      key = route_key(prefix, length);
      if (!routes.exists(key)) return;
      routes.delete(key);
      per_length[length]--;
    endfunction

    function bit has(addr_t prefix, int unsigned length);
      return routes.exists(route_key(prefix, length));
    endfunction

    function int unsigned size();
      return routes.size();
    endfunction

    function cay_route_table copy();
      cay_route_table other;
      other = new();
      other.routes = routes;
      other.per_length = per_length;
      return other;
    endfunction

    function answer_t lookup(addr_t addr);
      answer_t answer;
      for (int length = AddrWidth; length >= 0; length--) begin
        route_key_t key;
        if (per_length[length] == 0) continue;
        key = route_key(addr, length);
        if (routes.exists(key)) begin
          answer.status   = StatusHit;
          answer.next_hop = routes[key];
          answer.length   = LengthWidth'(length);
          return answer;
        end
      end
      answer.status   = StatusNoRoute;
      answer.next_hop = '0;
      answer.length   = '0;
      return answer;
    endfunction

    // List the routes in a stable order
    function void list(ref route_t routes_out[$]);
      routes_out.delete();
      foreach (routes[key]) begin
        route_t route;
        route.length   = key[AddrWidth+:LengthWidth];
        route.prefix   = key[AddrWidth-1:0];
        route.next_hop = routes[key];
        routes_out.push_back(route);
      end
    endfunction
  endclass

  function automatic cay_route_table table_copy(cay_route_table from);
    cay_route_table result;
    if (from != null) return from.copy();
    result = new();
    return result;
  endfunction

  // One change: route edits on one VRF, or a whole VRF replaced or removed
  class cay_route_change;
    int unsigned vrf;
    bit whole;
    bit valid = 1'b1;
    cay_route_table table_new;
    route_key_t keys[$];
    bit present[$];
    hop_t hops[$];
    string label;

    function void announce(addr_t prefix, int unsigned length, hop_t next_hop);
      keys.push_back(route_key(prefix, length));
      present.push_back(1'b1);
      hops.push_back(next_hop);
    endfunction

    function void withdraw(addr_t prefix, int unsigned length);
      keys.push_back(route_key(prefix, length));
      present.push_back(1'b0);
      hops.push_back('0);
    endfunction
  endclass

  // Reference model: longest match over the raw routes of each VRF
  class cay_route_ref;
    cay_route_table tables[int unsigned];
    bit pending;
    cay_route_change change;
    cay_route_table pending_table;
    bit pending_valid;

    // Route edits at scale are kept as the change itself and applied at commit, because a
    // copy of a full table per change costs more than the change
    bit in_place;

    local function bit edited(int unsigned vrf, addr_t addr, output answer_t answer);
      cay_route_table table_in;
      table_in = tables.exists(vrf) ? tables[vrf] : null;
      for (int length = AddrWidth; length >= 0; length--) begin
        route_key_t key;
        key = route_key(addr, length);
        foreach (change.keys[i])
        if (change.keys[i] == key) begin
          if (!change.present[i]) break;
          answer.status   = StatusHit;
          answer.next_hop = change.hops[i];
          answer.length   = LengthWidth'(length);
          return 1'b1;
        end
        if (table_in == null || table_in.per_length[length] == 0 || !table_in.routes.exists(key))
          continue;
        begin
          bit withdrawn;
          withdrawn = 1'b0;
          foreach (change.keys[i])
          if (change.keys[i] == key && !change.present[i]) withdrawn = 1'b1;
          if (withdrawn) continue;
        end
        answer.status   = StatusHit;
        answer.next_hop = table_in.routes[key];
        answer.length   = LengthWidth'(length);
        return 1'b1;
      end
      answer.status   = StatusNoRoute;
      answer.next_hop = '0;
      answer.length   = '0;
      return 1'b1;
    endfunction

    function answer_t lookup_in(cay_route_table table_in, bit valid, addr_t addr);
      answer_t answer;
      if (!valid || table_in == null) begin
        answer.status   = StatusNoVrf;
        answer.next_hop = '0;
        answer.length   = '0;
        return answer;
      end
      return table_in.lookup(addr);
    endfunction

    function answer_t lookup(int unsigned vrf, addr_t addr);
      return lookup_in(tables.exists(vrf) ? tables[vrf] : null, tables.exists(vrf), addr);
    endfunction

    // Answer once the pending change has been applied
    function answer_t lookup_new(int unsigned vrf, addr_t addr);
      answer_t answer;
      if (!pending || vrf != change.vrf) return lookup(vrf, addr);
      if (in_place && !change.whole) begin
        void'(edited(vrf, addr, answer));
        return answer;
      end
      return lookup_in(pending_table, pending_valid, addr);
    endfunction

    // Take a change as pending; the routes apply at commit
    function void begin_change(cay_route_change c);
      change  = c;
      pending = 1'b1;
      if (in_place && !c.whole) begin
        pending_valid = 1'b1;
        return;
      end
      if (c.whole) begin
        pending_valid = c.valid;
        pending_table = c.valid ? table_copy(c.table_new) : null;
        return;
      end
      pending_valid = 1'b1;
      pending_table = table_copy(tables.exists(c.vrf) ? tables[c.vrf] : null);
      foreach (c.keys[i]) begin
        addr_t prefix;
        int unsigned length;
        prefix = c.keys[i][AddrWidth-1:0];
        length = c.keys[i][AddrWidth+:LengthWidth];
        if (c.present[i]) pending_table.add(prefix, length, c.hops[i]);
        else pending_table.remove(prefix, length);
      end
    endfunction

    function void commit();
      if (!pending) return;
      if (in_place && !change.whole) begin
        if (!tables.exists(change.vrf)) tables[change.vrf] = new();
        foreach (change.keys[i]) begin
          addr_t prefix;
          int unsigned length;
          prefix = change.keys[i][AddrWidth-1:0];
          length = change.keys[i][AddrWidth+:LengthWidth];
          if (change.present[i]) tables[change.vrf].add(prefix, length, change.hops[i]);
          else tables[change.vrf].remove(prefix, length);
        end
        pending = 1'b0;
        return;
      end
      if (pending_valid) tables[change.vrf] = pending_table;
      else if (tables.exists(change.vrf)) tables.delete(change.vrf);
      pending = 1'b0;
      pending_table = null;
    endfunction

    function void abort();
      pending = 1'b0;
      pending_table = null;
    endfunction
  endclass

  // Node of the host's path-compressed binary trie
  class cay_route_node;
    addr_t prefix;
    int unsigned depth;
    bit is_route;
    hop_t next_hop;
    cay_route_node child[2];
    int unsigned top = NotPivot;
    int unsigned open_count[1:LevelRoute];
    int unsigned open_max[1:LevelRoute];

    function new(addr_t prefix_in, int unsigned depth_in);
      prefix = mask_addr(prefix_in, depth_in);
      depth  = depth_in;
    endfunction
  endclass

  // One bucket of a built tree
  class cay_route_bucket;
    int unsigned level;
    addr_t prefix;
    int unsigned pivot;
    bucket_key_t key;
    int index = -1;
    route_t routes[$];
    cay_route_bucket children[$];
    cay_route_bucket parent;
    bit dirty;
    bit below_dirty;
    bit write;

    function new(int unsigned level_in, addr_t prefix_in, int unsigned pivot_in);
      level = level_in;
      pivot = pivot_in;
      prefix = mask_addr(prefix_in, pivot_in);
      key = bucket_key(level_in, prefix_in, pivot_in);
    endfunction

    function int unsigned entry_count();
      return level == LevelRoute ? routes.size() : children.size();
    endfunction

    // Sort entries longest first, then by address
    function void order();
      for (int i = 1; i < routes.size(); i++) begin
        route_t item;
        int j;
        item = routes[i];
        j = i - 1;
        while (j >= 0 && (routes[j].length < item.length ||
                          (routes[j].length == item.length && routes[j].prefix > item.prefix))) begin
          routes[j+1] = routes[j];
          j--;
        end
        routes[j+1] = item;
      end
      for (int i = 1; i < children.size(); i++) begin
        cay_route_bucket item;
        int j;
        item = children[i];
        j = i - 1;
        while (j >= 0 && (children[j].pivot < item.pivot ||
                          (children[j].pivot == item.pivot && children[j].prefix > item.prefix))) begin
          children[j+1] = children[j];
          j--;
        end
        children[j+1] = item;
      end
    endfunction

    function bit same_content(cay_route_bucket other);
      if (other == null || other.level != level) return 1'b0;
      if (level == LevelRoute) begin
        if (other.routes.size() != routes.size()) return 1'b0;
        foreach (routes[i])
        if (routes[i].length != other.routes[i].length ||
              routes[i].prefix != other.routes[i].prefix ||
              routes[i].next_hop != other.routes[i].next_hop)
          return 1'b0;
        return 1'b1;
      end
      if (other.children.size() != children.size()) return 1'b0;
      foreach (children[i]) if (children[i].key != other.children[i].key) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Bucket tree of one VRF
  class cay_route_tree;
    cay_route_bucket buckets[bucket_key_t];
    cay_route_bucket root;
    int unsigned start_level;
    int unsigned per_level[1:LevelRoute];
  endclass

  // Images as the tables hold them, written by the host
  class cay_route_memory;
    image_t words[int unsigned];
    logic [VrfEntryBits-1:0] vrf[int unsigned];

    // Words as they stood before the writes of the last change committed
    image_t words_before[int unsigned];
    bit words_absent[int unsigned];
    logic [VrfEntryBits-1:0] vrf_before[int unsigned];

    static function int unsigned slot_of(int unsigned level, int unsigned index);
      return level * (1 << BucketIndexWidth) + index;
    endfunction

    // VRF entries take the slot numbers of level 0
    static function int unsigned vrf_slot(int unsigned vrf_number);
      return slot_of(0, vrf_number);
    endfunction

    static function int unsigned op_slot(write_op_t op);
      return op.kind == OpVrf ? vrf_slot(op.vrf) : slot_of(op.level, op.index);
    endfunction

    function void apply(write_op_t op);
      if (op.kind == OpVrf) vrf[op.vrf] = vrf_word(op.valid, op.level, op.index);
      else words[slot_of(op.level, op.index)] = with_parity(op.image, op.level);
    endfunction

    // Keep the words that a change is about to overwrite
    function void keep_before(ref write_op_t ops[$]);
      words_before.delete();
      words_absent.delete();
      vrf_before.delete();
      foreach (ops[i]) begin
        int unsigned slot;
        if (ops[i].kind == OpVrf) begin
          if (!vrf_before.exists(ops[i].vrf))
            vrf_before[ops[i].vrf] = vrf.exists(ops[i].vrf) ? vrf[ops[i].vrf] : '0;
          continue;
        end
        slot = slot_of(ops[i].level, ops[i].index);
        if (words_before.exists(slot) || words_absent.exists(slot)) continue;
        if (words.exists(slot)) words_before[slot] = words[slot];
        else words_absent[slot] = 1'b1;
      end
    endfunction

    function answer_t walk(int unsigned vrf_number, addr_t addr, output string trace);
      int unsigned slots[$];
      return walk_slots(vrf_number, addr, 1'b0, trace, slots);
    endfunction

    // Walk the stored images as the pipeline does, before the last change or after it, and
    // append the slot of every word read
    function answer_t walk_slots(int unsigned vrf_number, addr_t addr, bit earlier,
                                 output string trace, ref int unsigned slots[$]);
      cay_route_vrf_entry_t entry;
      answer_t answer;
      int unsigned level;
      int unsigned index;
      trace = "";
      answer.next_hop = '0;
      answer.length = '0;
      slots.push_back(vrf_slot(vrf_number));
      if (earlier && vrf_before.exists(vrf_number)) entry = vrf_before[vrf_number];
      else entry = vrf.exists(vrf_number) ? vrf[vrf_number] : '0;
      if (!entry.valid) begin
        answer.status = StatusNoVrf;
        return answer;
      end
      level = int'(entry.level) + 1;
      index = entry.index;
      forever begin
        image_t image;
        int unsigned pivot;
        int unsigned entries;
        int unsigned slot;
        bit absent;
        int found;
        entries = level_entries(level);
        slot = slot_of(level, index);
        slots.push_back(slot);
        absent = earlier && words_absent.exists(slot) || !words.exists(slot);
        if (absent) begin
          trace = $sformatf("%s L%0d[%0d] never written", trace, level, index);
          answer.status = StatusError;
          return answer;
        end
        image = earlier && words_before.exists(slot) ? words_before[slot] : words[slot];
        pivot = image[88*entries+:8];
        found = -1;
        for (int e = 0; e < entries; e++)
        if (entry_matches(addr, pivot, image[88*e+:88])) begin
          found = e;
          break;
        end
        trace = $sformatf("%s L%0d[%0d]P%0d:e%0d", trace, level, index, pivot, found);
        if (found < 0) begin
          answer.status = StatusNoRoute;
          return answer;
        end
        if (level == LevelRoute) begin
          cay_route_entry_t hit;
          hit = image[88*found+:88];
          answer.status = StatusHit;
          answer.next_hop = hit.payload;
          answer.length = hit.length;
          return answer;
        end
        begin
          cay_route_entry_t next;
          next  = image[88*found+:88];
          index = next.payload;
        end
        level++;
      end
    endfunction
  endclass

  // Host model: raw routes, bucket trees, allocators and change plans
  class cay_route_host;
    cay_route_table routes[int unsigned];
    cay_route_tree trees[int unsigned];
    int unsigned free_list[1:LevelRoute][$];
    int unsigned limit[1:LevelRoute];
    int unsigned used[1:LevelRoute];
    cay_route_memory memory;
    bit junk = 1'b1;
    string reason;

    // In-place plans: the share of route edits tried that way, and the order of the default
    // rewrites
    int unsigned in_place_percent;
    write_order_e in_place_order = OrderAscending;
    bit last_in_place;

    // Plan figures
    int unsigned changes_planned;
    int unsigned changes_in_place;
    int unsigned changes_in_place_multi;
    int unsigned changes_rejected;
    longint unsigned bucket_writes;
    int unsigned bucket_writes_max;
    int unsigned regions_whole;

    // Working state of one build
    local cay_route_tree building;
    local bit build_failed;

    function new();
      string order_name;
      memory = new();
      void'($value$plusargs("IN_PLACE_PERCENT=%d", in_place_percent));
      if ($value$plusargs("IN_PLACE_ORDER=%s", order_name))
        case (order_name)
          "descending": in_place_order = OrderDescending;
          "random": in_place_order = OrderRandom;
          default: in_place_order = OrderAscending;
        endcase
      for (int unsigned level = 1; level <= LevelRoute; level++) begin
        int unsigned count;
        count = level_count(level);
        limit[level] = count;
        for (int unsigned i = 0; i < count; i++) free_list[level].push_back(i);
        free_list[level].shuffle();
      end
    endfunction

    function int unsigned free_count(int unsigned level);
      int unsigned room;
      room = limit[level] > used[level] ? limit[level] - used[level] : 0;
      return room < free_list[level].size() ? room : free_list[level].size();
    endfunction

    function bit has_vrf(int unsigned vrf);
      return trees.exists(vrf);
    endfunction

    // Insert one route into the compressed trie
    local function void insert(cay_route_node root, addr_t prefix, int unsigned length,
                               hop_t next_hop);
      cay_route_node node;
      node   = root;
      prefix = mask_addr(prefix, length);
      forever begin
        cay_route_node next;
        bit side;
        int unsigned shared;
        if (node.depth == length) begin
          node.is_route = 1'b1;
          node.next_hop = next_hop;
          return;
        end
        side = addr_bit(prefix, node.depth);
        next = node.child[side];
        if (next == null) begin
          cay_route_node leaf;
          leaf = new(prefix, length);
          leaf.is_route = 1'b1;
          leaf.next_hop = next_hop;
          node.child[side] = leaf;
          return;
        end
        shared = common_length(next.prefix, prefix, next.depth < length ? next.depth : length);
        if (shared == next.depth) begin
          node = next;
          continue;
        end
        begin
          cay_route_node split;
          split = new(prefix, shared);
          split.child[addr_bit(next.prefix, shared)] = next;
          node.child[side] = split;
          if (shared == length) begin
            split.is_route = 1'b1;
            split.next_hop = next_hop;
          end else begin
            cay_route_node leaf;
            leaf = new(prefix, length);
            leaf.is_route = 1'b1;
            leaf.next_hop = next_hop;
            split.child[addr_bit(prefix, shared)] = leaf;
          end
          return;
        end
      end
    endfunction

    // Give no edge more than 64 bits, so that a child always fits its parent's entry
    local function void split_edges(cay_route_node node);
      for (int side = 0; side < 2; side++) begin
        cay_route_node next;
        next = node.child[side];
        if (next == null) continue;
        if (next.depth > node.depth + SuffixReach) begin
          cay_route_node middle;
          middle = new(next.prefix, node.depth + SuffixReach);
          middle.child[addr_bit(next.prefix, middle.depth)] = next;
          node.child[side] = middle;
        end
        split_edges(node.child[side]);
      end
    endfunction

    // Open items that a child passes to its parent at one level
    local function void contribution(cay_route_node node, int unsigned level,
                                     output int unsigned count, output int unsigned longest);
      count   = 0;
      longest = 0;
      if (node == null || node.top <= level) return;
      count   = node.open_count[level];
      longest = node.open_max[level];
      if (level < LevelRoute && node.top <= level + 1) begin
        count++;
        if (node.depth > longest) longest = node.depth;
      end
    endfunction

    // Choose pivots bottom-up
    local function void carve(cay_route_node node, bit has_default);
      for (int side = 0; side < 2; side++)
      if (node.child[side] != null) carve(node.child[side], has_default || node.is_route);
      if (!build_failed) settle(node, has_default);
    endfunction

    // Close a child's items into buckets of its own while the node would overflow, or while
    // an item would sit more than 64 bits below the node. A pivot forced by depth is placed
    // as high as the items allow, on a new node in the edge when needed.
    local function void settle(cay_route_node node, bit has_default);
      forever begin
        int unsigned raise_side;
        int unsigned raise_level;
        int unsigned raise_longest;
        bit raise;
        bit by_depth;
        raise = 1'b0;
        by_depth = 1'b0;
        for (int unsigned level = 1; level <= LevelRoute; level++) begin
          node.open_count[level] = (level == LevelRoute && node.is_route) ? 1 : 0;
          node.open_max[level]   = (level == LevelRoute && node.is_route) ? node.depth : 0;
          for (int side = 0; side < 2; side++) begin
            int unsigned count;
            int unsigned longest;
            contribution(node.child[side], level, count, longest);
            node.open_count[level] += count;
            if (count > 0 && longest > node.open_max[level]) node.open_max[level] = longest;
          end
        end

        // Depth first, then capacity, from the route level up
        for (int level = LevelRoute; level >= 1 && !raise; level--) begin
          for (int side = 0; side < 2; side++) begin
            int unsigned count;
            int unsigned longest;
            contribution(node.child[side], level, count, longest);
            if (count > 0 && longest > node.depth + SuffixReach) begin
              raise = 1'b1;
              by_depth = 1'b1;
              raise_side = side;
              raise_level = level;
              raise_longest = longest;
              break;
            end
          end
        end
        for (int level = LevelRoute; level >= 1 && !raise; level--) begin
          int unsigned capacity;
          int unsigned need;
          capacity = level_entries(level);
          need = node.open_count[level] + (level == LevelRoute ? int'(has_default) : 1);
          if (need > capacity) begin
            int unsigned best;
            best = 0;
            for (int side = 0; side < 2; side++) begin
              int unsigned count;
              int unsigned longest;
              contribution(node.child[side], level, count, longest);
              if (count > best) begin
                best = count;
                raise_side = side;
              end
            end
            raise = 1'b1;
            raise_level = level;
          end
        end
        if (!raise) return;
        if (raise_level <= 1) begin
          reason = $sformatf("level 1 overflows under %0h/%0d", node.prefix, node.depth);
          build_failed = 1'b1;
          return;
        end
        if (by_depth && raise_longest - SuffixReach < node.child[raise_side].depth &&
            raise_longest - SuffixReach > node.depth) begin
          cay_route_node middle;
          cay_route_node below;
          below = node.child[raise_side];
          middle = new(below.prefix, raise_longest - SuffixReach);
          middle.child[addr_bit(below.prefix, middle.depth)] = below;
          node.child[raise_side] = middle;
          settle(middle, has_default || node.is_route);
        end
        node.child[raise_side].top = raise_level;
      end
    endfunction

    // Turn the pivots into buckets, top-down, with each route bucket's default route
    local function void collect(cay_route_node node, cay_route_bucket current[1:LevelRoute],
                                bit has_default, route_t default_route);
      if (node.top != NotPivot) begin
        for (int unsigned level = node.top; level <= LevelRoute; level++) begin
          cay_route_bucket bucket;
          bucket = new(level, node.prefix, node.depth);
          building.buckets[bucket.key] = bucket;
          building.per_level[level]++;
          if (level > node.top) begin
            bucket.parent = current[level-1];
            current[level-1].children.push_back(bucket);
          end else if (level > building.start_level) begin
            bucket.parent = current[level-1];
            current[level-1].children.push_back(bucket);
          end else building.root = bucket;
          if (level == LevelRoute && has_default) bucket.routes.push_back(default_route);
          current[level] = bucket;
        end
      end
      if (node.is_route) begin
        route_t route;
        route.prefix   = node.prefix;
        route.length   = node.depth;
        route.next_hop = node.next_hop;
        current[LevelRoute].routes.push_back(route);
        has_default   = 1'b1;
        default_route = route;
      end
      for (int side = 0; side < 2; side++)
      if (node.child[side] != null) collect(node.child[side], current, has_default, default_route);
    endfunction

    // Build the tree of a route set, or return null when it cannot be built
    function cay_route_tree build(cay_route_table table_in);
      route_t none;
      route_t list [$];
      none.prefix   = '0;
      none.length   = 0;
      none.next_hop = '0;
      if (table_in != null) table_in.list(list);
      return build_below(list, '0, 0, 0, 1'b0, none);
    endfunction

    // Build the tree of the routes under one pivot, with its root at a given level (0 lets
    // the routes choose), or return null when they need a level above it
    function cay_route_tree build_below(ref route_t list[$], input addr_t prefix,
                                        input int unsigned depth, input int unsigned level,
                                        input bit has_default, input route_t default_route);
      cay_route_node   root;
      cay_route_bucket current[1:LevelRoute];
      root = new(prefix, depth);
      foreach (list[i]) insert(root, list[i].prefix, list[i].length, list[i].next_hop);
      split_edges(root);
      build_failed = 1'b0;
      carve(root, has_default);
      if (build_failed) return null;
      building = new();
      building.start_level = LevelRoute;
      for (int l = LevelRoute - 1; l >= 1; l--)
      if (root.open_count[l] > 0) building.start_level = l;
      if (level != 0) begin
        if (building.start_level < level) begin
          reason =
              $sformatf("routes under %0h/%0d need level %0d", prefix, depth, building.start_level);
          return null;
        end
        building.start_level = level;
      end
      root.top = building.start_level;
      collect(root, current, has_default, default_route);
      foreach (building.buckets[key]) building.buckets[key].order();
      return building;
    endfunction

    // Entry fields past the prefix are never compared, so fill them with noise
    local function logic [SuffixWidth-1:0] suffix_of(addr_t prefix, int unsigned length,
                                                     int unsigned pivot);
      logic [SuffixWidth-1:0] keep;
      logic [SuffixWidth-1:0] noise;
      int unsigned span;
      span = length > pivot ? length - pivot : 0;
      if (span > SuffixWidth) span = SuffixWidth;
      keep  = span == 0 ? '0 : ~(SuffixWidth'(0)) << (SuffixWidth - span);
      noise = junk ? {$urandom(), $urandom()} : '0;
      return (window_of(prefix, pivot) & keep) | (noise & ~keep);
    endfunction

    function image_t encode(cay_route_bucket bucket);
      image_t image;
      int unsigned entries;
      entries = level_entries(bucket.level);
      image   = '0;
      if (junk) for (int i = 0; i < UpperWordBits / 32; i++) image[32*i+:32] = $urandom();
      for (int unsigned e = 0; e < entries; e++) begin
        cay_route_entry_t entry;
        entry = image[88*e+:88];
        if (e < bucket.entry_count()) begin
          if (bucket.level == LevelRoute) begin
            entry.length = LengthWidth'(bucket.routes[e].length);
            entry.suffix =
                suffix_of(bucket.routes[e].prefix, bucket.routes[e].length, bucket.pivot);
            entry.payload = bucket.routes[e].next_hop;
          end else begin
            cay_route_bucket child;
            child = bucket.children[e];
            entry.length = LengthWidth'(child.pivot);
            entry.suffix = suffix_of(child.prefix, child.pivot, bucket.pivot);
            entry.payload = PayloadWidth'(child.index);
          end
        end else entry.length = EmptyLength;
        image[88*e+:88] = entry;
      end
      image[88*entries+:8] = LengthWidth'(bucket.pivot);
      if (bucket.level == LevelRoute) image[UpperWordBits-1:RouteWordBits] = '0;
      return image;
    endfunction

    // Mark new buckets whose content differs from the old tree, and those above them
    local function bit mark(cay_route_bucket bucket, cay_route_tree old);
      if (old.buckets.exists(bucket.key) && old.buckets[bucket.key] == bucket) begin
        bucket.dirty = 1'b0;
        bucket.below_dirty = 1'b0;
        return 1'b0;
      end
      bucket.dirty = !old.buckets.exists(bucket.key) ||
          !bucket.same_content(old.buckets[bucket.key]);
      bucket.below_dirty = 1'b0;
      foreach (bucket.children[i]) if (mark(bucket.children[i], old)) bucket.below_dirty = 1'b1;
      return bucket.dirty || bucket.below_dirty;
    endfunction

    local function void gather(cay_route_bucket bucket, ref cay_route_bucket out[$]);
      if (bucket.dirty || bucket.below_dirty)
        foreach (bucket.children[i]) gather(bucket.children[i], out);
      out.push_back(bucket);
    endfunction

    local function void old_below(cay_route_bucket bucket, ref cay_route_bucket out[$]);
      foreach (bucket.children[i]) begin
        old_below(bucket.children[i], out);
        out.push_back(bucket.children[i]);
      end
    endfunction

    // Plan a change as bottom-up writes into free buckets and one link, and commit it to
    // the host's own state. Returns 0 and changes nothing when it cannot be placed.
    function bit plan(cay_route_change change, ref write_op_t ops[$], ref int unsigned freed[$]);
      cay_route_table table_new;
      cay_route_tree  old;
      cay_route_tree  tree;

      ops.delete();
      freed.delete();
      reason = "";

      // Route set after the change
      if (change.whole) table_new = change.valid ? table_copy(change.table_new) : null;
      else begin
        table_new = table_copy(routes.exists(change.vrf) ? routes[change.vrf] : null);
        foreach (change.keys[i]) begin
          if (change.present[i])
            table_new.add(change.keys[i][AddrWidth-1:0], change.keys[i][AddrWidth+:LengthWidth],
                          change.hops[i]);
          else
            table_new.remove(change.keys[i][AddrWidth-1:0], change.keys[i][AddrWidth+:LengthWidth]);
        end
      end
      old = trees.exists(change.vrf) ? trees[change.vrf] : null;

      // Removal of a VRF
      if (table_new == null) begin
        if (old != null) begin
          write_op_t op;
          op.kind  = OpVrf;
          op.vrf   = change.vrf;
          op.valid = 1'b0;
          op.level = 1;
          op.index = 0;
          op.image = '0;
          ops.push_back(op);
          foreach (old.buckets[key]) begin
            freed.push_back(cay_route_memory::slot_of(old.buckets[key].level, old.buckets[key].index
                            ));
          end
        end
        memory_commit(ops, freed);
        if (routes.exists(change.vrf)) routes.delete(change.vrf);
        if (trees.exists(change.vrf)) trees.delete(change.vrf);
        changes_planned++;
        return 1'b1;
      end

      tree = build(table_new);
      if (tree == null) begin
        changes_rejected++;
        return 1'b0;
      end

      return emit(change, table_new, old, tree, ops, freed);
    endfunction

    // Write the buckets that differ from the old tree into free places, children first, then
    // the link, and commit the result to the host's own state
    local function bit emit(cay_route_change change, cay_route_table table_new, cay_route_tree old,
                            cay_route_tree tree, ref write_op_t ops[$], ref int unsigned freed[$]);
      cay_route_bucket link;
      cay_route_bucket order[$];
      cay_route_bucket stale[$];
      int unsigned need[1:LevelRoute];
      bit vrf_write;
      int unsigned writes;

      // Find the one bucket to rewrite in place, or move the root
      vrf_write = 1'b0;
      link = null;
      if (old == null || change.whole) begin
        vrf_write = 1'b1;
        void'(mark_all(tree.root));
      end else if (old.root.key != tree.root.key) begin
        vrf_write = 1'b1;
        void'(mark(tree.root, old));
      end else begin
        void'(mark(tree.root, old));
        link = tree.root;
        forever begin
          cay_route_bucket down;
          int unsigned branches;
          if (link.dirty) break;
          branches = 0;
          down = null;
          foreach (link.children[i])
          if (link.children[i].dirty || link.children[i].below_dirty) begin
            branches++;
            down = link.children[i];
          end
          if (branches != 1) break;
          if (!old.buckets.exists(down.key)) break;
          link = down;
        end
      end

      // New buckets below the link, children first
      if (vrf_write) gather(tree.root, order);
      else foreach (link.children[i]) gather(link.children[i], order);
      for (int unsigned level = 1; level <= LevelRoute; level++) need[level] = 0;
      foreach (order[i]) begin
        cay_route_bucket bucket;
        bucket = order[i];
        bucket.write = bucket.dirty || bucket.below_dirty;
        if (bucket.write) need[bucket.level]++;
      end
      if (!vrf_write && !link.dirty && !link.below_dirty) begin
        // Nothing changed
        trees[change.vrf] = tree;
        foreach (tree.buckets[key]) tree.buckets[key].index = old.buckets[key].index;
        routes[change.vrf] = table_new;
        changes_planned++;
        return 1'b1;
      end
      for (int unsigned level = 1; level <= LevelRoute; level++)
      if (need[level] > free_count(level)) begin
        reason = $sformatf("level %0d needs %0d free buckets, %0d left", level, need[level],
                           free_count(level));
        changes_rejected++;
        return 1'b0;
      end

      // Keep every unchanged bucket in its place
      foreach (tree.buckets[key]) begin
        cay_route_bucket bucket;
        bucket = tree.buckets[key];
        if (bucket.write) continue;
        if (old == null || !old.buckets.exists(key) || (bucket.dirty && bucket != link)) begin
          reason = $sformatf("internal: unchanged bucket L%0d P%0d has no old place", bucket.level,
                             bucket.pivot);
          changes_rejected++;
          return 1'b0;
        end
        bucket.index = old.buckets[key].index;
      end

      // Old buckets that the change leaves unreachable
      if (old != null) begin
        if (vrf_write) begin
          old_below(old.root, stale);
          stale.push_back(old.root);
        end else old_below(old.buckets[link.key], stale);
        foreach (stale[i]) begin
          bucket_key_t key;
          key = stale[i].key;
          if (!tree.buckets.exists(key) || tree.buckets[key].write)
            freed.push_back(cay_route_memory::slot_of(stale[i].level, stale[i].index));
        end
      end

      // Writes into free buckets, then the link
      writes = 0;
      foreach (order[i]) begin
        if (!order[i].write) continue;
        order[i].index = free_list[order[i].level].pop_front();
        used[order[i].level]++;
      end
      foreach (order[i]) begin
        write_op_t op;
        if (!order[i].write) continue;
        op.kind  = OpBucket;
        op.level = order[i].level;
        op.index = order[i].index;
        op.image = encode(order[i]);
        op.vrf   = change.vrf;
        op.valid = 1'b1;
        ops.push_back(op);
        writes++;
      end
      begin
        write_op_t op;
        op.vrf   = change.vrf;
        op.valid = 1'b1;
        if (vrf_write) begin
          op.kind  = OpVrf;
          op.level = tree.start_level;
          op.index = tree.root.index;
          op.image = '0;
        end else begin
          link.index = old.buckets[link.key].index;
          op.kind = OpBucket;
          op.level = link.level;
          op.index = link.index;
          op.image = encode(link);
          writes++;
        end
        ops.push_back(op);
      end
      bucket_writes += writes;
      if (writes > bucket_writes_max) bucket_writes_max = writes;

      memory_commit(ops, freed);
      trees[change.vrf]  = tree;
      routes[change.vrf] = table_new;
      changes_planned++;
      return 1'b1;
    endfunction

    // Copy of a bucket for a new tree, clear of plan marks
    local function cay_route_bucket clone(cay_route_bucket bucket);
      cay_route_bucket copy;
      copy = new(bucket.level, bucket.prefix, bucket.pivot);
      copy.index = bucket.index;
      copy.routes = bucket.routes;
      copy.children = bucket.children;
      return copy;
    endfunction

    // Longest route of a set that is shorter than a pivot and covers it
    local function bit default_of(cay_route_table table_in, addr_t prefix, int unsigned pivot,
                                  output route_t found);
      found.prefix   = '0;
      found.length   = 0;
      found.next_hop = '0;
      for (int length = int'(pivot) - 1; length >= 0; length--) begin
        route_key_t key;
        if (table_in.per_length[length] == 0) continue;
        key = route_key(prefix, length);
        if (table_in.routes.exists(key)) begin
          found.prefix   = mask_addr(prefix, length);
          found.length   = length;
          found.next_hop = table_in.routes[key];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Buckets of a subtree and the routes that its route-level buckets hold
    local function void subtree(cay_route_bucket bucket, ref cay_route_bucket out[$],
                                ref route_t held[$]);
      out.push_back(bucket);
      if (bucket.level == LevelRoute) begin
        foreach (bucket.routes[i])
        if (bucket.routes[i].length >= bucket.pivot) held.push_back(bucket.routes[i]);
      end else foreach (bucket.children[i]) subtree(bucket.children[i], out, held);
    endfunction

    // Give the route-level buckets below a bucket outside the rebuilt subtree their new
    // default route, copying each changed bucket and the buckets above it
    local function void fix_defaults(cay_route_bucket bucket, cay_route_table table_in,
                                     int unsigned length, ref cay_route_bucket path[$],
                                     ref cay_route_bucket copies[bucket_key_t],
                                     input cay_route_tree tree);
      path.push_back(bucket);
      if (bucket.level != LevelRoute) begin
        foreach (bucket.children[i])
        fix_defaults(bucket.children[i], table_in, length, path, copies, tree);
      end else begin
        route_t want;
        bit has;
        int at;
        at = -1;
        foreach (bucket.routes[i]) if (bucket.routes[i].length < bucket.pivot) at = i;
        if (at < 0 || bucket.routes[at].length <= length) begin
          has = default_of(table_in, bucket.prefix, bucket.pivot, want);
          if (has != (at >= 0) || has && (want.length != bucket.routes[at].length ||
              want.prefix != bucket.routes[at].prefix || want.next_hop != bucket.routes[at].next_hop)) begin
            cay_route_bucket copy;
            foreach (path[k])
            if (!copies.exists(path[k].key)) begin
              copies[path[k].key] = clone(path[k]);
              tree.buckets[path[k].key] = copies[path[k].key];
            end
            copy = copies[bucket.key];
            if (at >= 0) copy.routes.delete(at);
            if (has) copy.routes.push_back(want);
            copy.order();
          end
        end
      end
      void'(path.pop_back());
    endfunction

    // Find the route-level bucket whose walk a route's prefix takes, and the upper buckets on
    // the way down, or null where no child covers the prefix
    local function cay_route_bucket holder_of(cay_route_tree tree, addr_t prefix,
                                              int unsigned length, ref cay_route_bucket path[$]);
      cay_route_bucket bucket;
      bucket = tree.root;
      while (bucket.level != LevelRoute) begin
        cay_route_bucket next;
        next = null;
        path.push_back(bucket);
        foreach (bucket.children[i])
        if (bucket.children[i].pivot <= length && mask_addr(
                prefix, bucket.children[i].pivot
            ) == bucket.children[i].prefix) begin
          next = bucket.children[i];
          break;
        end
        if (next == null) return null;
        bucket = next;
      end
      return bucket;
    endfunction

    // Plan a change of one route by rebuilding only the subtree of the lowest upper bucket
    // above it that can take the result, and by rewriting the default route of buckets
    // outside that subtree. Whole-VRF changes and anything that no subtree takes go to plan().
    function bit plan_local(cay_route_change change, ref write_op_t ops[$],
                            ref int unsigned freed[$]);
      cay_route_tree old;
      cay_route_table table_in;
      cay_route_bucket path[$];
      cay_route_bucket bucket;
      addr_t prefix;
      int unsigned length;
      route_t changed;
      bit existed;
      hop_t hop_before;

      if (change.whole || change.keys.size() != 1 || !trees.exists(
              change.vrf
          ) || trees[change.vrf].start_level == LevelRoute)
        return plan(change, ops, freed);
      ops.delete();
      freed.delete();
      reason = "";
      old = trees[change.vrf];
      table_in = routes[change.vrf];
      length = change.keys[0][AddrWidth+:LengthWidth];
      prefix = mask_addr(change.keys[0][AddrWidth-1:0], length);
      changed.prefix = prefix;
      changed.length = length;
      changed.next_hop = change.hops[0];

      // Clear the marks of earlier plans from the buckets that the new tree shares
      foreach (old.buckets[key]) begin
        old.buckets[key].dirty = 1'b0;
        old.buckets[key].below_dirty = 1'b0;
        old.buckets[key].write = 1'b0;
      end

      // Walk down to the route-level bucket that holds the route
      bucket = holder_of(old, prefix, length, path);
      if (bucket == null) return plan(change, ops, freed);

      // Edit the host's set in place, undone on a rejection
      existed = table_in.has(prefix, length);
      hop_before = existed ? table_in.routes[route_key(prefix, length)] : '0;
      if (change.present[0]) table_in.add(prefix, length, change.hops[0]);
      else table_in.remove(prefix, length);

      for (int k = path.size() - 1; k >= 0; k--) begin
        cay_route_bucket region;
        cay_route_bucket members[$];
        cay_route_bucket copies[bucket_key_t];
        cay_route_bucket chain[$];
        route_t held[$];
        route_t kept[$];
        route_t base;
        bit has_base;
        cay_route_tree part;
        cay_route_tree tree;
        bit ok;

        // Rebuild the subtree of the region with the route set after the change
        region = path[k];
        subtree(region, members, held);
        foreach (held[i])
        if (held[i].length != length || held[i].prefix != prefix) kept.push_back(held[i]);
        if (change.present[0]) kept.push_back(changed);
        has_base = default_of(table_in, region.prefix, region.pivot, base);
        part = build_below(kept, region.prefix, region.pivot, region.level, has_base, base);
        if (part == null || part.root.key != region.key) continue;

        // New tree: the old one with the region replaced and the buckets above it copied
        tree = new();
        tree.buckets = old.buckets;
        tree.start_level = old.start_level;
        tree.per_level = old.per_level;
        foreach (members[i]) begin
          tree.buckets.delete(members[i].key);
          tree.per_level[members[i].level]--;
        end
        foreach (part.buckets[key]) begin
          tree.buckets[key] = part.buckets[key];
          tree.per_level[part.buckets[key].level]++;
        end
        copies[region.key] = part.root;
        for (int j = 0; j < k; j++) begin
          copies[path[j].key] = clone(path[j]);
          tree.buckets[path[j].key] = copies[path[j].key];
        end

        // Buckets beside the path whose pivots lie inside the route take it as a default
        for (int j = 0; j < k; j++)
        foreach (path[j].children[i]) begin
          cay_route_bucket side;
          side = path[j].children[i];
          if (side == path[j+1] || side.pivot <= length || mask_addr(side.prefix, length) != prefix)
            continue;
          fix_defaults(side, table_in, length, chain, copies, tree);
        end

        // Point every copy at the copies of its children
        foreach (copies[key])
        foreach (copies[key].children[i])
        if (copies.exists(copies[key].children[i].key))
          copies[key].children[i] = copies[copies[key].children[i].key];
        tree.root = copies[path[0].key];
        ok = emit(change, table_in, old, tree, ops, freed);
        if (!ok) begin
          if (existed) table_in.add(prefix, length, hop_before);
          else table_in.remove(prefix, length);
        end
        return ok;
      end

      // No subtree takes it: rebuild the whole VRF
      if (existed) table_in.add(prefix, length, hop_before);
      else table_in.remove(prefix, length);
      regions_whole++;
      return plan(change, ops, freed);
    endfunction

    // Plan a change in place when the knob draws it and the change allows it, else with
    // one link
    function bit plan_change(cay_route_change change, ref write_op_t ops[$],
                             ref int unsigned freed[$]);
      last_in_place = 1'b0;
      if (in_place_percent != 0 && $urandom_range(99) < in_place_percent)
        if (plan_in_place(change, ops, freed)) return 1'b1;
      return plan(change, ops, freed);
    endfunction

    // Plan one route edit as in-place rewrites of its own route-level bucket and then of
    // every route-level bucket whose default route it changes, in the chosen order. The
    // tree keeps its shape. Returns 0 and changes nothing when the edit needs a split, is
    // no edit, or the VRF is rebuilt whole.
    function bit plan_in_place(cay_route_change change, ref write_op_t ops[$],
                               ref int unsigned freed[$]);
      cay_route_tree tree;
      cay_route_table table_in;
      cay_route_bucket own;
      cay_route_bucket path[$];
      cay_route_bucket affected[$];
      cay_route_bucket written[$];
      route_t defaults[$];
      bit default_kept[$];
      addr_t prefix;
      int unsigned length;
      bit existed;
      hop_t hop_before;
      int at;

      if (change.whole || change.keys.size() != 1 || !trees.exists(
              change.vrf
          ) || !routes.exists(
              change.vrf
          ))
        return 1'b0;
      tree = trees[change.vrf];
      table_in = routes[change.vrf];
      length = change.keys[0][AddrWidth+:LengthWidth];
      prefix = mask_addr(change.keys[0][AddrWidth-1:0], length);
      existed = table_in.has(prefix, length);
      hop_before = existed ? table_in.routes[route_key(prefix, length)] : '0;
      if (!change.present[0] && !existed) return 1'b0;
      if (change.present[0] && existed && hop_before == change.hops[0]) return 1'b0;

      // Walk down to the route-level bucket that holds the route
      own = holder_of(tree, prefix, length, path);
      if (own == null) return 1'b0;
      at = -1;
      foreach (own.routes[i])
      if (own.routes[i].length == length && own.routes[i].prefix == prefix) at = i;
      if (existed != (at >= 0)) return 1'b0;
      if (!existed && (own.routes.size() >= RouteEntries || length > own.pivot + SuffixReach))
        return 1'b0;

      // Route-level buckets whose pivot the route covers and whose default route changes.
      // A full bucket that would gain a default needs a split, so the edit falls back.
      if (change.present[0]) table_in.add(prefix, length, change.hops[0]);
      else table_in.remove(prefix, length);
      foreach (tree.buckets[key]) begin
        cay_route_bucket other;
        route_t want;
        bit has;
        int old_at;
        other = tree.buckets[key];
        if (other.level != LevelRoute || other.pivot <= length || mask_addr(
                other.prefix, length
            ) != prefix)
          continue;
        old_at = -1;
        foreach (other.routes[i]) if (other.routes[i].length < other.pivot) old_at = i;
        has = default_of(table_in, other.prefix, other.pivot, want);
        if (has == (old_at >= 0) && (!has || want.length == other.routes[old_at].length &&
            want.prefix == other.routes[old_at].prefix &&
            want.next_hop == other.routes[old_at].next_hop))
          continue;
        if (has && old_at < 0 && other.routes.size() >= RouteEntries) begin
          if (existed) table_in.add(prefix, length, hop_before);
          else table_in.remove(prefix, length);
          return 1'b0;
        end
        affected.push_back(other);
        defaults.push_back(want);
        default_kept.push_back(has);
      end

      // Edit the own bucket and give each affected bucket its new default
      if (!change.present[0]) own.routes.delete(at);
      else if (existed) own.routes[at].next_hop = change.hops[0];
      else begin
        route_t route;
        route.prefix   = prefix;
        route.length   = length;
        route.next_hop = change.hops[0];
        own.routes.push_back(route);
        own.order();
      end
      foreach (affected[k]) begin
        cay_route_bucket other;
        other = affected[k];
        foreach (other.routes[i])
        if (other.routes[i].length < other.pivot) begin
          other.routes.delete(i);
          break;
        end
        if (default_kept[k]) other.routes.push_back(defaults[k]);
        other.order();
      end

      // Order the default rewrites by pivot address
      for (int i = 1; i < affected.size(); i++) begin
        cay_route_bucket item;
        int j;
        item = affected[i];
        j = i - 1;
        while (j >= 0 && (affected[j].prefix > item.prefix ||
                          (affected[j].prefix == item.prefix && affected[j].pivot > item.pivot))) begin
          affected[j+1] = affected[j];
          j--;
        end
        affected[j+1] = item;
      end
      if (in_place_order == OrderDescending) affected.reverse();
      else if (in_place_order == OrderRandom) affected.shuffle();

      // Own bucket first, then the defaults
      ops.delete();
      freed.delete();
      reason = "";
      written.push_back(own);
      foreach (affected[i]) written.push_back(affected[i]);
      foreach (written[i]) begin
        write_op_t op;
        op.kind  = OpBucket;
        op.level = LevelRoute;
        op.index = written[i].index;
        op.image = encode(written[i]);
        op.vrf   = change.vrf;
        op.valid = 1'b1;
        ops.push_back(op);
      end
      memory_commit(ops, freed);
      bucket_writes += ops.size();
      if (ops.size() > bucket_writes_max) bucket_writes_max = ops.size();
      changes_planned++;
      changes_in_place++;
      if (ops.size() > 1) changes_in_place_multi++;
      last_in_place = 1'b1;
      return 1'b1;
    endfunction

    local function bit mark_all(cay_route_bucket bucket);
      bucket.dirty = 1'b1;
      bucket.below_dirty = bucket.children.size() != 0;
      foreach (bucket.children[i]) void'(mark_all(bucket.children[i]));
      return 1'b1;
    endfunction

    // Record the images and return freed buckets to the front of their lists
    local function void memory_commit(ref write_op_t ops[$], ref int unsigned freed[$]);
      memory.keep_before(ops);
      foreach (ops[i]) memory.apply(ops[i]);
      foreach (freed[i]) begin
        int unsigned level;
        int unsigned index;
        level = freed[i] >> BucketIndexWidth;
        index = freed[i] & ((1 << BucketIndexWidth) - 1);
        free_list[level].push_front(index);
        used[level]--;
      end
    endfunction

    // Check the form rules that the engine checks, and the tree invariants
    function string check_tree(int unsigned vrf);
      cay_route_tree tree;
      if (!trees.exists(vrf)) return "";
      tree = trees[vrf];
      foreach (tree.buckets[key]) begin
        cay_route_bucket bucket;
        bucket = tree.buckets[key];
        if (bucket.entry_count() > level_entries(bucket.level))
          return $sformatf(
              "L%0d P%0d holds %0d entries", bucket.level, bucket.pivot, bucket.entry_count()
          );
        if (bucket.level == LevelRoute) begin
          foreach (bucket.routes[i])
          if (bucket.routes[i].length > bucket.pivot + SuffixReach)
            return $sformatf("route /%0d in bucket P%0d", bucket.routes[i].length, bucket.pivot);
        end else begin
          if (bucket.children.size() == 0 ||
              bucket.children[$].pivot != bucket.pivot ||
              bucket.children[$].prefix != bucket.prefix)
            return $sformatf("L%0d P%0d has no default child", bucket.level, bucket.pivot);
          foreach (bucket.children[i])
          if (bucket.children[i].pivot > bucket.pivot + SuffixReach ||
                bucket.children[i].pivot < bucket.pivot)
            return $sformatf(
                "L%0d P%0d holds child P%0d", bucket.level, bucket.pivot, bucket.children[i].pivot
            );
        end
      end
      if (tree.start_level == LevelRoute && tree.root.pivot != 0)
        return "route-level root with a pivot";
      return "";
    endfunction
  endclass

endpackage
