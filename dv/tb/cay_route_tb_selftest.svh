// Host model self-test against the reference, no DUT

// Draw an address inside, at the edges of, or outside a route
function automatic addr_t address_near(addr_t prefix, int unsigned length, int unsigned how);
  addr_t low;
  low = {$urandom(), $urandom(), $urandom(), $urandom()};
  case (how)
    0: return mask_addr(prefix, length);
    1: return mask_addr(prefix, length) | ~prefix_mask(length);
    2: return mask_addr(prefix, length) - 1;
    3: return (mask_addr(prefix, length) | ~prefix_mask(length)) + 1;
    4: return low;
    default: return mask_addr(prefix, length) | (low & ~prefix_mask(length));
  endcase
endfunction

// Random route of a given length, often inside one of a few allocations
function automatic addr_t random_prefix(int unsigned length, addr_t base, int unsigned base_length);
  addr_t value;
  value = {$urandom(), $urandom(), $urandom(), $urandom()};
  if (base_length > 0 && base_length < length)
    value = mask_addr(base, base_length) | (value & ~prefix_mask(base_length));
  return mask_addr(value, length);
endfunction

// Check one VRF's images against the reference for a spread of keys
function automatic int unsigned selftest_compare(cay_route_memory memory, cay_route_ref reference,
                                                 int unsigned vrf, bit use_new, int unsigned keys,
                                                 route_t focus[$], string where);
  int unsigned bad;
  route_t pool[$];
  bad = 0;
  if (reference.tables.exists(vrf)) reference.tables[vrf].list(pool);
  if (use_new && reference.pending && reference.pending_table != null)
    reference.pending_table.list(pool);
  foreach (focus[i]) pool.push_back(focus[i]);
  for (int unsigned k = 0; k < keys; k++) begin
    addr_t   addr;
    answer_t want;
    answer_t seen;
    string   trace;
    if (pool.size() == 0 || $urandom_range(9) == 0)
      addr = {$urandom(), $urandom(), $urandom(), $urandom()};
    else begin
      route_t route;
      route = k < focus.size() * 6 ? focus[k%focus.size()] : pool[$urandom_range(pool.size()-1)];
      addr = address_near(route.prefix, route.length,
                          k < focus.size() * 6 ? k / focus.size() : $urandom_range(5));
    end
    want = use_new ? reference.lookup_new(vrf, addr) : reference.lookup(vrf, addr);
    seen = memory.walk(vrf, addr, trace);
    if (want != seen) begin
      bad++;
      if (bad <= 3)
        fail($sformatf(
             "%s: vrf %0d addr %032h want %0d/%0d/%0d walk %0d/%0d/%0d via%s",
             where,
             vrf,
             addr,
             want.status,
             want.next_hop,
             want.length,
             seen.status,
             seen.next_hop,
             seen.length,
             trace
             ));
    end
  end
  return bad;
endfunction

// Apply a plan one write at a time: the old answers hold until the link, the new ones after it
function automatic bit selftest_change(cay_route_host host_in, cay_route_ref reference,
                                       cay_route_memory memory, cay_route_change change,
                                       int unsigned keys);
  write_op_t ops[$];
  int unsigned freed[$];
  bit live[int unsigned];
  route_t focus[$];
  bit ok;
  foreach (host_in.trees[vrf])
  foreach (host_in.trees[vrf].buckets[key])
  live[cay_route_memory::slot_of(host_in.trees[vrf].buckets[key].level,
                                 host_in.trees[vrf].buckets[key].index)] = 1'b1;
  foreach (change.keys[i]) begin
    route_t route;
    route.prefix   = change.keys[i][AddrWidth-1:0];
    route.length   = change.keys[i][AddrWidth+:LengthWidth];
    route.next_hop = change.hops[i];
    focus.push_back(route);
  end
  reference.begin_change(change);
  ok = host_in.plan(change, ops, freed);
  if (!ok) begin
    reference.abort();
    return 1'b0;
  end
  foreach (ops[i]) begin
    bit last;
    last = i == ops.size() - 1;
    if (!last && ops[i].kind == OpBucket && live.exists(
            cay_route_memory::slot_of(ops[i].level, ops[i].index)
        ))
      fail($sformatf(
           "%s: write %0d of %0d goes to live bucket L%0d[%0d]",
           change.label,
           i,
           ops.size(),
           ops[i].level,
           ops[i].index
           ));
    if (!last && ops[i].kind == OpVrf)
      fail($sformatf("%s: VRF write before the link", change.label));
    memory.apply(ops[i]);
    if (!last && i % 4 == 0)
      void'(selftest_compare(
          memory,
          reference,
          change.vrf,
          1'b0,
          keys / 4 + 1,
          focus,
          $sformatf(
              "%s before link, write %0d", change.label, i)
      ));
  end
  void'(selftest_compare(
      memory, reference, change.vrf, 1'b1, keys, focus, $sformatf("%s after link", change.label)
  ));
  reference.commit();
  begin
    string problem;
    problem = host_in.check_tree(change.vrf);
    if (problem != "") fail($sformatf("%s: tree invariant: %s", change.label, problem));
  end
  return 1'b1;
endfunction

// Table of clustered routes with the lengths of a small public table
function automatic cay_route_table make_table(int unsigned count, int unsigned clusters,
                                              int unsigned longest, int unsigned hop_base);
  cay_route_table table_out;
  addr_t bases[$];
  table_out = new();
  for (int unsigned c = 0; c < clusters; c++)
  bases.push_back({
                  16'h2000 | 16'($urandom_range(16'h0fff)),
                  112'({$urandom(), $urandom(), $urandom(), $urandom()})
                  });
  while (table_out.size() < count) begin
    int unsigned length;
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 45) length = 48;
    else if (pick < 56) length = 32;
    else if (pick < 64) length = 44;
    else if (pick < 72) length = 40;
    else if (pick < 76) length = 36;
    else if (pick < 88) length = $urandom_range(28, 47);
    else if (pick < 96) length = $urandom_range(49, 64);
    else if (pick < 98) length = $urandom_range(65, 128);
    else length = $urandom_range(0, 27);
    if (length > longest) length = longest;
    table_out.add(random_prefix(length, bases[$urandom_range(clusters-1)], 20), length,
                  NextHopWidth'(hop_base + $urandom_range(4095)));
  end
  return table_out;
endfunction

// Clusters of /128 hosts that each need a level-3 pivot of their own
function automatic cay_route_table make_host_clusters(
    int unsigned clusters, int unsigned hosts, int unsigned subnet_length, int unsigned hop_base);
  cay_route_table table_out;
  table_out = new();
  for (int unsigned c = 0; c < clusters; c++) begin
    addr_t subnet;
    subnet = mask_addr({$urandom(), $urandom(), $urandom(), $urandom()}, subnet_length);
    for (int unsigned h = 0; h < hosts; h++)
    table_out.add(
        subnet | (addr_t'({$urandom(), $urandom(), $urandom(), $urandom()}) & ~prefix_mask(
        subnet_length)), 128, NextHopWidth'(hop_base + c * 64 + h));
  end
  return table_out;
endfunction

task automatic test_host_model();
  cay_route_host host_sw;
  cay_route_ref reference;
  cay_route_memory memory;
  cay_route_table tables[5];
  int unsigned start_want[5];
  int unsigned churn_vrf;
  route_t churn_pool[$];
  int unsigned applied;
  int unsigned rejected;
  host_sw = new();
  reference = new();
  memory = new();

  // One VRF per start level
  tables[1] = new();
  tables[1].add('0, 0, 16'd10);
  tables[1].add(128'h2001_0db8 << 96, 32, 16'd11);
  tables[1].add(128'h2001_0db8_0001_0002 << 64, 64, 16'd12);
  start_want[1] = 4;
  tables[2] = make_table(300, 4, 64, 1000);
  tables[2].add(128'h2001_0db8_0001_0002_0000_0000_0000_0001, 128, 16'd20);
  tables[2].add(128'h2001_0db8_0001_0002_0000_0000_0000_0000, 100, 16'd21);
  start_want[2] = 3;
  tables[3] = make_host_clusters(2, 24, 112, 2000);
  start_want[3] = 2;
  tables[4] = make_host_clusters(50, 24, 112, 3000);
  start_want[4] = 1;
  for (int unsigned vrf = 1; vrf <= 4; vrf++) begin
    cay_route_change change;
    change = new();
    change.vrf = vrf;
    change.whole = 1'b1;
    change.table_new = tables[vrf];
    change.label = $sformatf("load vrf %0d", vrf);
    if (!selftest_change(host_sw, reference, memory, change, 400))
      fail($sformatf("vrf %0d rejected: %s", vrf, host_sw.reason));
    else begin
      note($sformatf(
           "vrf %0d: %0d routes, start level %0d, buckets %0d/%0d/%0d/%0d",
           vrf,
           tables[vrf].size(),
           host_sw.trees[vrf].start_level,
           host_sw.trees[vrf].per_level[1],
           host_sw.trees[vrf].per_level[2],
           host_sw.trees[vrf].per_level[3],
           host_sw.trees[vrf].per_level[4]
           ));
      check(host_sw.trees[vrf].start_level == start_want[vrf], $sformatf(
            "vrf %0d starts at level %0d, not %0d",
            vrf,
            host_sw.trees[vrf].start_level,
            start_want[vrf]
            ));
    end
  end

  // Unused VRF
  begin
    string   trace;
    answer_t seen;
    seen = memory.walk(7, '0, trace);
    check(seen.status == StatusNoVrf, "unused VRF walks");
  end

  // Random announce, withdraw and next-hop changes
  churn_vrf = 2;
  applied   = 0;
  rejected  = 0;
  for (int unsigned n = 0; n < 400; n++) begin
    cay_route_change change;
    int unsigned kind;
    change = new();
    change.vrf = churn_vrf;
    reference.tables[churn_vrf].list(churn_pool);
    kind = $urandom_range(9);
    if (kind < 4 || churn_pool.size() == 0) begin
      int unsigned length;
      route_t near;
      near   = churn_pool.size() ? churn_pool[$urandom_range(churn_pool.size()-1)] : '{default: 0};
      length = $urandom_range(3) == 0 ? $urandom_range(0, 128) : $urandom_range(16, 64);
      change.announce(random_prefix(
                      length, near.prefix, near.length < length ? near.length : length / 2), length,
                      NextHopWidth'($urandom()));
      change.label = $sformatf("change %0d announce /%0d", n, length);
    end else if (kind < 8) begin
      route_t gone;
      gone = churn_pool[$urandom_range(churn_pool.size()-1)];
      change.withdraw(gone.prefix, gone.length);
      change.label = $sformatf("change %0d withdraw /%0d", n, gone.length);
    end else begin
      route_t moved;
      moved = churn_pool[$urandom_range(churn_pool.size()-1)];
      change.announce(moved.prefix, moved.length, NextHopWidth'($urandom()));
      change.label = $sformatf("change %0d next hop /%0d", n, moved.length);
    end
    if (selftest_change(host_sw, reference, memory, change, 60)) applied++;
    else rejected++;
  end
  note($sformatf(
       "churn: %0d applied, %0d rejected, %0d bucket writes, %0.2f per change, max %0d",
       applied,
       rejected,
       host_sw.bucket_writes,
       real'(host_sw.bucket_writes) / real'(host_sw.changes_planned),
       host_sw.bucket_writes_max
       ));

  // Short route above many route buckets, then withdrawn
  begin
    cay_route_change change;
    change = new();
    change.vrf = 4;
    change.announce('0, 1, 16'd77);
    change.label = "short route";
    void'(selftest_change(host_sw, reference, memory, change, 300));
    change = new();
    change.vrf = 4;
    change.withdraw('0, 1);
    change.label = "short route withdrawn";
    void'(selftest_change(host_sw, reference, memory, change, 300));
  end

  // Withdraw a VRF down to nothing, then remove it
  begin
    route_t pool[$];
    reference.tables[3].list(pool);
    foreach (pool[i]) begin
      cay_route_change change;
      change = new();
      change.vrf = 3;
      change.withdraw(pool[i].prefix, pool[i].length);
      change.label = $sformatf("merge withdraw %0d", i);
      void'(selftest_change(host_sw, reference, memory, change, 20));
    end
    check(host_sw.trees[3].start_level == LevelRoute,
          "empty VRF did not fall back to the route level");
    begin
      cay_route_change change;
      change = new();
      change.vrf = 3;
      change.whole = 1'b1;
      change.valid = 1'b0;
      change.label = "remove vrf 3";
      void'(selftest_change(host_sw, reference, memory, change, 20));
    end
  end

  // Every image the host holds is the one written
  foreach (host_sw.memory.words[slot])
    if (!memory.words.exists(slot) || memory.words[slot] != host_sw.memory.words[slot])
      fail($sformatf("host image %0d differs from the written one", slot));
  note($sformatf(
       "buckets in use %0d/%0d/%0d/%0d",
       host_sw.used[1],
       host_sw.used[2],
       host_sw.used[3],
       host_sw.used[4]
       ));
endtask
