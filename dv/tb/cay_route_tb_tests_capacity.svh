// Capacity, churn and replacement tests at full size
`ifndef CAY_ROUTE_TB_DISPATCH

// Shape inputs from the test list
string capacity_shape;
int unsigned capacity_size;
int unsigned capacity_vrfs;
longint unsigned capacity_seed;

function automatic void capacity_args(string shape, int unsigned size, int unsigned vrfs);
  capacity_shape = shape;
  capacity_size  = size;
  capacity_vrfs  = vrfs;
  capacity_seed  = 1;
  void'($value$plusargs("SHAPE=%s", capacity_shape));
  void'($value$plusargs("SIZE=%d", capacity_size));
  void'($value$plusargs("VRFS=%d", capacity_vrfs));
  void'($value$plusargs("SEED=%d", capacity_seed));
endfunction

// Load every table of the shape, preloaded with +PRELOAD, else through the window
task automatic capacity_load(output bit ok);
  bit preload;
  int unsigned loaded;
  preload = $test$plusargs("PRELOAD");
  ok = 1'b1;
  loaded = 0;
  foreach (shape_tables[vrf]) begin
    bit vrf_ok;
    if (preload) vrf_ok = preload_vrf(vrf, shape_tables[vrf]);
    else vrf_load(vrf, shape_tables[vrf], vrf_ok);
    if (!vrf_ok) begin
      ok = 1'b0;
      return;
    end
    loaded++;
    if (loaded % 128 == 0 || shape_tables[vrf].size() > 1000)
      note($sformatf(
           "%0s %0d of %0d VRFs (vrf %0d, %0d routes)",
           preload ? "planned" : "loaded",
           loaded,
           shape_tables.size(),
           vrf,
           shape_tables[vrf].size()
           ));
  end
  if (preload) begin
    preload_tables();
    preload_readback(12);
  end
  source_refresh();
endtask

// Buckets per level, fill and start levels of every loaded VRF
function automatic void capacity_report(string label);
  longint unsigned buckets[1:LevelRoute];
  longint unsigned entries[1:LevelRoute];
  int unsigned starts[1:LevelRoute];
  foreach (buckets[level]) begin
    buckets[level] = 0;
    entries[level] = 0;
    starts[level]  = 0;
  end
  foreach (host.trees[vrf]) begin
    string problem;
    starts[host.trees[vrf].start_level]++;
    foreach (host.trees[vrf].buckets[key]) begin
      cay_route_bucket bucket;
      bucket = host.trees[vrf].buckets[key];
      buckets[bucket.level]++;
      entries[bucket.level] += bucket.entry_count();
    end
    problem = host.check_tree(vrf);
    if (problem != "") fail($sformatf("vrf %0d tree: %s", vrf, problem));
  end
  note($sformatf(
       "%0s buckets per level: level 1 %0d/%0d, level 2 %0d/%0d, level 3 %0d/%0d, route %0d/%0d",
       label,
       buckets[1],
       level_count(
           1
       ),
       buckets[2],
       level_count(
           2
       ),
       buckets[3],
       level_count(
           3
       ),
       buckets[4],
       level_count(
           4
       )
       ));
  note($sformatf(
       "%0s fill: level 1 %0.1f%%, level 2 %0.1f%%, level 3 %0.1f%%, route %0.1f%% of the entries of the buckets used",
       label,
       buckets[1] ? 100.0 * entries[1] / (buckets[1] * UpperEntries) : 0.0,
       buckets[2] ? 100.0 * entries[2] / (buckets[2] * UpperEntries) : 0.0,
       buckets[3] ? 100.0 * entries[3] / (buckets[3] * UpperEntries) : 0.0,
       buckets[4] ? 100.0 * entries[4] / (buckets[4] * RouteEntries) : 0.0
       ));
  note($sformatf(
       "%0s VRFs by start level: %0d/%0d/%0d/%0d", label, starts[1], starts[2], starts[3], starts[4]
       ));
  foreach (host.trees[vrf]) if (host.routes[vrf].size() > 1000) report_tree(vrf);
endfunction

// Keys from the shape's VRFs, the largest weighted up, with edge keys of its routes
task automatic capacity_traffic(int unsigned keys);
  int unsigned vrfs[$];
  int unsigned largest;
  int unsigned largest_size;
  int unsigned picked;
  largest = 0;
  largest_size = 0;
  foreach (shape_tables[vrf])
    if (shape_tables[vrf].size() > largest_size) begin
      largest = vrf;
      largest_size = shape_tables[vrf].size();
    end
  picked = 0;
  foreach (shape_tables[vrf]) begin
    if (picked < 24 || vrf % 61 == 0) vrfs.push_back(vrf);
    picked++;
  end
  repeat (vrfs.size() + 8) vrfs.push_back(largest);
  vrfs.push_back(VrfCount - 1);
  foreach (shape_tables[vrf]) if (vrf < 4 || vrf % 113 == 0) send_edges(vrf, 24);
  send_edges(largest, 400);

  // Sink always ready first, for the latency, then with backpressure
  traffic_start(vrfs, 0, 100);
  wait_cycles(keys / 2);
  sink_ready_percent = 70;
  source_gap_percent = 10;
  wait_cycles(keys / 2);
  drain();
  check(sb_latency_checked > 0, "no key left with the queue empty and the sink ready");
endtask

task automatic test_capacity();
  bit ok;
  int unsigned keys;
  capacity_args("public", 262144, 1023);
  keys = 40000;
  void'($value$plusargs("KEYS=%d", keys));
  shape_build(capacity_shape, capacity_size, capacity_vrfs, capacity_seed);
  shape_report();
  capacity_load(ok);
  if (!ok) return;
  capacity_report($sformatf("shape %0s", capacity_shape));
  note($sformatf(
       "host pool use: %0d/%0d/%0d/%0d", host.used[1], host.used[2], host.used[3], host.used[4]));
  capacity_traffic(keys);
endtask

// Isolated host in a /64 of its own that the VRF does not hold yet
function automatic route_t isolated_new(cay_route_table table_in);
  route_t route;
  forever begin
    addr_t net;
    net = shape_addr();
    net[AddrWidth-1-:32] = 32'h2001_0db8;
    net = mask_addr(net, 64);
    if (table_in.lookup(net).length == 64 || table_in.has(net, 64)) continue;
    route.prefix   = net | addr_t'({shape_random(), shape_random()});
    route.length   = 128;
    route.next_hop = shape_hop();
    if (ref_model.lookup(0, route.prefix).status == StatusHit) continue;
    return route;
  end
endfunction

// Add isolated hosts in shrinking batches until a single host is rejected
task automatic test_capacity_reject();
  int unsigned vrfs[$];
  int unsigned batch;
  int unsigned changes;
  bit ok;
  capacity_args("isolated", 16384, 0);
  shape_build("isolated", capacity_size, 0, capacity_seed);
  shape_report();
  capacity_load(ok);
  if (!ok) return;
  capacity_report("before growth");
  vrfs = '{0, 0, 0, 1};
  traffic_start(vrfs, 0, 80);
  batch = 512;
  void'($value$plusargs("BATCH=%d", batch));
  changes = 0;
  while (batch >= 1) begin
    cay_route_change change;
    route_t added[$];
    longint unsigned commands_before;
    int unsigned used_before[1:LevelRoute];
    int unsigned words_before;
    int unsigned routes_before;
    change = new();
    change.vrf = 0;
    for (int unsigned i = 0; i < batch; i++) begin
      route_t route;
      route = isolated_new(ref_model.tables[0]);
      change.announce(route.prefix, route.length, route.next_hop);
      added.push_back(route);
    end
    commands_before = slot_commands + data_writes;
    used_before = host.used;
    words_before = host.memory.words.size();
    routes_before = ref_model.tables[0].size();
    apply_change(change, ok);
    changes++;
    if (ok) begin
      note($sformatf(
           "added %0d hosts, %0d routes, buckets in use %0d/%0d/%0d/%0d",
           batch,
           ref_model.tables[0].size(),
           host.used[1],
           host.used[2],
           host.used[3],
           host.used[4]
           ));
      foreach (added[i]) if (i < 16) send_key(0, added[i].prefix);
      continue;
    end

    // Rejected: nothing sent, nothing changed
    note($sformatf(
         "rejected %0d hosts at %0d routes, buckets in use %0d/%0d/%0d/%0d: %0s",
         batch,
         routes_before,
         host.used[1],
         host.used[2],
         host.used[3],
         host.used[4],
         host.reason
         ));
    check(slot_commands + data_writes == commands_before, "a rejected change sent commands");
    check(host.used == used_before && host.memory.words.size() == words_before,
          "a rejected change took buckets");
    check(ref_model.tables[0].size() == routes_before && host.routes[0].size() == routes_before,
          "a rejected change altered the route set");
    foreach (added[i]) begin
      check(!host.routes[0].has(added[i].prefix, added[i].length),
            "a rejected route is in the host's set");
      if (i < 16) begin
        send_key(0, added[i].prefix);
        send_key(0, address_near(added[i].prefix, 64, 5));
      end
    end
    batch = batch > 4 ? batch / 4 : batch > 1 ? 1 : 0;
  end
  capacity_report("at rejection");
  note($sformatf(
       "%0d changes, %0d routes held at the first rejected single host",
       changes,
       ref_model.tables[0].size()
       ));
  send_edges(0, 200);
  wait_cycles(4000);
  drain();
endtask

// A VRF replaced by a different one under full-rate keys, old before and new after its link
task automatic test_vrf_replace_full();
  int unsigned vrfs[$];
  cay_route_table first;
  cay_route_table second;
  route_t both[$];
  route_t more[$];
  bit ok;
  capacity_args("public", 16384, 0);
  shape_seed(capacity_seed);
  first  = shape_public(capacity_size);
  second = shape_public(capacity_size);
  note($sformatf("replacing %0d routes with %0d", first.size(), second.size()));
  vrfs = '{5, 5, 5, 6};
  vrf_load(6, shape_small(16), ok);
  vrf_load(5, first, ok);
  report_tree(5);
  traffic_start(vrfs, 0, 100);
  first.list(both);
  second.list(more);
  foreach (more[i]) both.push_back(more[i]);
  source_pool[5] = both;
  wait_cycles(2000);
  vrf_load(5, second, ok, 1'b1);
  report_tree(5);
  source_pool[5] = both;
  wait_cycles(2000);
  vrf_load(5, first, ok, 1'b1);
  report_tree(5);
  wait_cycles(2000);
  drain();
  foreach (windows[id])
    note($sformatf(
         "change %0d: link slot %0d, %0d keys in the window, %0d old, %0d new",
         id,
         windows[id].link_cycle,
         windows[id].keys,
         windows[id].keys_old,
         windows[id].keys_new
         ));
  foreach (windows[id])
    if (id > 2)
      check(windows[id].link_known && windows[id].keys_old > 100 && windows[id].keys_new > 0,
            $sformatf("replacement %0d saw too few keys on either side of its link", id));
  check(sb_latency_checked > 0, "no key left with the queue empty and the sink ready");
endtask

// Apply one change planned on its subtree, inside a window, without listing the routes again
task automatic churn_apply(input cay_route_change change, output bit ok);
  write_op_t ops[$];
  int unsigned freed[$];
  int unsigned window;
  ref_model.begin_change(change);
  ok = host.plan_local(change, ops, freed);
  if (!ok) begin
    ref_model.abort();
    return;
  end
  if (ops.size() == 0) begin
    ref_model.commit();
    return;
  end
  window = window_open(1'b0);
  foreach (ops[i]) send_op(ops[i]);
  engine_wait_idle();
  window_close(window);
  ref_model.commit();
endtask

// Length group of the public mix, drawn by share
function automatic int unsigned churn_group();
  int unsigned pick;
  pick = shape_random() % 1000;
  for (int unsigned g = 0; g < PublicGroups; g++) begin
    if (pick < public_group(g).share) return g;
    pick -= public_group(g).share;
  end
  return 14;
endfunction

// Route changes on the full public table under full-rate keys and sink backpressure
task automatic test_churn();
  int unsigned vrfs[$];
  int unsigned changes;
  route_t live[$];
  int unsigned kinds[3];
  int unsigned rejected;
  int unsigned splits;
  int unsigned merges;
  longint unsigned writes_before;
  int unsigned planned_before;
  int unsigned whole_before;
  longint unsigned cycle_before;
  bit ok;
  capacity_args("public", 262144, 1023);
  changes = 300;
  void'($value$plusargs("CHANGES=%d", changes));
  shape_build("public", capacity_size, capacity_vrfs, capacity_seed);
  shape_report();
  capacity_load(ok);
  if (!ok) return;
  capacity_report("before churn");
  ref_model.in_place = 1'b1;
  ref_model.tables[0].list(live);

  vrfs = '{0, 0, 0, 0, 0, 0, 0, 1, 2, 3};
  traffic_start(vrfs, 0, 70);
  writes_before = host.bucket_writes;
  planned_before = host.changes_planned;
  whole_before = host.regions_whole;
  host.bucket_writes_max = 0;
  cycle_before = cycle;
  kinds = '{0, 0, 0};
  rejected = 0;
  splits = 0;
  merges = 0;
  for (int unsigned n = 0; n < changes; n++) begin
    cay_route_change change;
    int unsigned kind;
    int unsigned at;
    route_t route;
    change = new();
    change.vrf = 0;
    kind = shape_random() % 10 < 4 ? 0 : shape_random() % 3 == 0 ? 2 : 1;
    at = shape_random() % live.size();
    if (kind == 0) begin
      // Announce a new route in the mix, below or above a held one
      route_t near;
      near = live[at];
      route.length = public_length(churn_group());
      route.prefix = near.length < route.length ? shape_below(
          near.prefix, near.length, route.length) : mask_addr(near.prefix, route.length);
      route.next_hop = shape_hop();
      if (ref_model.tables[0].has(route.prefix, route.length)) kind = 2;
    end else begin
      route = live[at];
      if (route.length == 0) kind = 2;
      route.next_hop = shape_hop();
    end
    if (kind == 1) change.withdraw(route.prefix, route.length);
    else change.announce(route.prefix, route.length, route.next_hop);
    for (int unsigned how = 0; how < 3; how++)
    send_key(0, address_near(route.prefix, route.length, shape_random() % 8));
    begin
      int unsigned used_before;
      used_before = host.used[LevelRoute];
      churn_apply(change, ok);
      if (host.used[LevelRoute] > used_before) splits++;
      if (host.used[LevelRoute] < used_before) merges++;
    end
    if (!ok) begin
      rejected++;
      if (rejected <= 10) note($sformatf("change %0d rejected: %0s", n, host.reason));
    end else begin
      kinds[kind]++;
      if (kind == 0) begin
        live.push_back(route);
        source_pool[0].push_back(route);
      end else if (kind == 1) begin
        live[at] = live[live.size()-1];
        void'(live.pop_back());
      end else if (!ref_model.tables[0].has(route.prefix, route.length))
        fail("a next-hop change lost its route");
    end

    // Alternate a ready sink, for the latency, with backpressure
    if (n % 200 == 100) sink_ready_percent = 100;
    if (n % 200 == 0) sink_ready_percent = 60 + shape_random() % 35;
    if (n % 500 == 499 || n + 1 == changes)
      note($sformatf(
           "change %0d of %0d: %0d routes, writes per change %0.2f (max %0d), %0d whole rebuilds, %0d rejected, %0d keys",
           n + 1,
           changes,
           ref_model.tables[0].size(),
           real'(host.bucket_writes - writes_before) / real'(host.changes_planned - planned_before),
           host.bucket_writes_max,
           host.regions_whole - whole_before,
           rejected,
           sb_keys
           ));
  end
  drain();
  capacity_report("after churn");
  note($sformatf(
       "churn: %0d announced, %0d withdrawn, %0d next hops changed, %0d rejected, in %0d cycles",
       kinds[0],
       kinds[1],
       kinds[2],
       rejected,
       cycle - cycle_before
       ));
  note($sformatf("route-level splits %0d, merges %0d", splits, merges));
  begin
    route_t none[$];
    int unsigned bad;
    bad = selftest_compare(host.memory, ref_model, 0, 1'b0, 20000, none, "host images after churn");
    note($sformatf("host images walked for 20000 addresses, %0d differ from the reference", bad));
  end
  note($sformatf(
       "bucket writes per change: mean %0.2f, max %0d over %0d changes",
       real'(host.bucket_writes - writes_before) / real'(host.changes_planned - planned_before),
       host.bucket_writes_max,
       host.changes_planned - planned_before
       ));
  check(host.check_tree(0) == "", $sformatf("tree after churn: %0s", host.check_tree(0)));
  check(sb_latency_checked > 0, "no key left with the queue empty and the sink ready");
  check(rejected == 0, $sformatf("%0d changes rejected", rejected));
endtask
`else
"capacity": test_capacity();
"churn": test_churn();
"capacity_reject": test_capacity_reject();
"vrf_replace_full": test_vrf_replace_full();
`endif
