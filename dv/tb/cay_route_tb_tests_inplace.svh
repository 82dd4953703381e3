// In-place default rewrite tests
`ifndef CAY_ROUTE_TB_DISPATCH

localparam int unsigned InPlaceVrf = 20;
localparam int unsigned InPlaceRoutes = 1500;

// Aim the drawn keys at every route-level bucket of a VRF and at the changed route
function automatic void aim_at_buckets(int unsigned vrf, addr_t prefix, int unsigned length);
  route_t regions[$];
  route_t region;
  region.next_hop = '0;
  foreach (host.trees[vrf].buckets[key]) begin
    cay_route_bucket bucket;
    bucket = host.trees[vrf].buckets[key];
    if (bucket.level != LevelRoute) continue;
    region.prefix = bucket.prefix;
    region.length = bucket.pivot;
    regions.push_back(region);
  end
  region.prefix = prefix;
  region.length = length;
  regions.push_back(region);
  source_pool[vrf] = regions;
endfunction

// Send one route edit planned in place, in an exact window
task automatic in_place_step(input string label, input addr_t prefix, input int unsigned length,
                             input bit present, input hop_t next_hop,
                             input int unsigned min_writes);
  cay_route_change change;
  int unsigned id;
  int unsigned switched;
  bit ok;
  change = new();
  change.vrf = InPlaceVrf;
  change.label = label;
  if (present) change.announce(prefix, length, next_hop);
  else change.withdraw(prefix, length);
  aim_at_buckets(InPlaceVrf, prefix, length);
  id = window_next;
  apply_change(change, ok, 1'b1);
  check(ok && host.last_in_place, $sformatf("%s: not planned in place", label));
  check(host.check_tree(InPlaceVrf) == "", $sformatf("%s: %s", label, host.check_tree(InPlaceVrf)));
  if (!windows.exists(id) || !windows[id].grouped) begin
    fail($sformatf("%s: no window of several writes", label));
    return;
  end

  // Let the keys of the window come back before the figures are read
  wait_cycles(2 * Latency);
  switched = window_group_new.exists(id) ? window_group_new[id].size() : 0;
  note($sformatf(
       "%s: %0d in-place writes, %0d keys in the window (%0d old, %0d new), %0d groups seen switching",
       label,
       windows[id].writes,
       windows[id].keys,
       windows[id].keys_old,
       windows[id].keys_new,
       switched
       ));
  check(windows[id].writes >= min_writes, $sformatf(
        "%s: %0d writes, expected at least %0d", label, windows[id].writes, min_writes));
  check(switched >= windows[id].writes / 4, $sformatf(
        "%s: only %0d of %0d groups seen switching", label, switched, windows[id].writes));
  wait_cycles(200);
endtask

task automatic test_in_place_defaults();
  int unsigned vrfs[$];
  write_order_e orders[3];
  cay_route_table table_in;
  addr_t block;
  addr_t short_prefix;
  addr_t middle_prefix;
  int unsigned below;
  bit ok;

  // Load /48 routes under one /32 and ::/0, so that every route bucket below the /32 holds
  // ::/0 as its default and keeps room for one
  block = 128'h2001_0db8 << 96;
  short_prefix = 128'h20 << 120;
  middle_prefix = 128'h2001 << 112;
  table_in = new();
  table_in.add('0, 0, 16'd7);
  while (table_in.size() < InPlaceRoutes)
    table_in.add(random_prefix(48, block, 32), 48, NextHopWidth'($urandom()));
  vrfs = '{InPlaceVrf};
  traffic_start(vrfs, 0, 100);
  vrf_load(InPlaceVrf, table_in, ok, 1'b1);
  report_tree(InPlaceVrf);
  if (!ok) return;

  // Count the route buckets that every short route covers
  below = 0;
  foreach (host.trees[InPlaceVrf].buckets[key]) begin
    cay_route_bucket bucket;
    bucket = host.trees[InPlaceVrf].buckets[key];
    if (bucket.level == LevelRoute && bucket.pivot >= 32 && mask_addr(bucket.prefix, 32) == block)
      below++;
  end
  note($sformatf("%0d route buckets below %032h/32", below, block));
  check(below >= 50, $sformatf("only %0d route buckets below the /32", below));

  // Insert, change and withdraw two nested short routes in each order
  host.in_place_percent = 100;
  orders = '{OrderAscending, OrderDescending, OrderRandom};
  foreach (orders[round]) begin
    host.in_place_order = orders[round];
    note($sformatf("in-place order %s", orders[round].name()));
    in_place_step("announce /8", short_prefix, 8, 1'b1, hop_t'(100 + round), below + 1);
    in_place_step("announce /16", middle_prefix, 16, 1'b1, hop_t'(200 + round), below + 1);
    in_place_step("next hop /16", middle_prefix, 16, 1'b1, hop_t'(300 + round), below + 1);
    in_place_step("withdraw /16", middle_prefix, 16, 1'b0, '0, below + 1);
    in_place_step("withdraw /8", short_prefix, 8, 1'b0, '0, below + 1);
  end

  // Take ::/0 away from every bucket and give it back
  in_place_step("withdraw ::/0", '0, 0, 1'b0, '0, below + 1);
  in_place_step("announce ::/0", '0, 0, 1'b1, 16'd8, below + 1);
  host.in_place_percent = 0;
  send_edges(InPlaceVrf, 40);
  wait_cycles(500);
  drain();
endtask

// Random edits of nested routes, half of them planned in place, with the sink always ready
// and under backpressure in turn
task automatic test_in_place_churn();
  int unsigned vrfs[$];
  int unsigned changes;
  int unsigned grouped;
  int unsigned grouped_exact;
  cay_route_table table_in;
  addr_t top;
  addr_t blocks[$];
  bit ok;
  changes = 400;
  void'($value$plusargs("CHANGES=%d", changes));
  if (host.in_place_percent == 0) host.in_place_percent = 50;
  host.in_place_order = OrderRandom;

  // Nest /36 to /48 routes in /32 blocks under one /16
  top = 128'h2001 << 112;
  table_in = new();
  table_in.add(top, 16, 16'd1);
  for (int unsigned b = 0; b < 24; b++) begin
    blocks.push_back(random_prefix(32, top, 16));
    table_in.add(blocks[b], 32, NextHopWidth'(100 + b));
  end
  while (table_in.size() < 2000) begin
    int unsigned length;
    length = $urandom_range(9) < 3 ? 4 * $urandom_range(9, 11) : 48;
    table_in.add(random_prefix(length, blocks[$urandom_range(blocks.size()-1)], 32), length,
                 NextHopWidth'($urandom()));
  end
  vrfs = '{InPlaceVrf, InPlaceVrf, InPlaceVrf, 0};
  traffic_start(vrfs, 0, 100);
  vrf_load(InPlaceVrf, table_in, ok, 1'b1);
  report_tree(InPlaceVrf);
  if (!ok) return;

  grouped = 0;
  grouped_exact = 0;
  for (int unsigned n = 0; n < changes; n++) begin
    cay_route_change change;
    route_t pool[$];
    route_t picked;
    int unsigned kind;
    int unsigned id;
    bit exact;

    // Switch the sink between always ready and backpressure every 25 changes
    exact = (n / 25) % 2 == 0;
    sink_ready_percent = exact ? 100 : 70;

    // Pick an edit: a short route of the nest, or any route
    change = new();
    change.vrf = InPlaceVrf;
    ref_model.tables[InPlaceVrf].list(pool);
    kind = $urandom_range(9);
    if (kind < 3) begin
      picked.length = $urandom_range(4) == 0 ? 16 : 32;
      picked.prefix = picked.length == 16 ? top : blocks[$urandom_range(blocks.size()-1)];
    end else if (kind < 6) begin
      picked.length = $urandom_range(9) < 3 ? 4 * $urandom_range(9, 11) : 48;
      picked.prefix = random_prefix(picked.length, blocks[$urandom_range(blocks.size()-1)], 32);
    end else picked = pool[$urandom_range(pool.size()-1)];
    if (ref_model.tables[InPlaceVrf].has(picked.prefix, picked.length) && $urandom_range(1) == 0)
      change.withdraw(picked.prefix, picked.length);
    else change.announce(picked.prefix, picked.length, NextHopWidth'($urandom()));

    aim_at_buckets(InPlaceVrf, picked.prefix, picked.length);
    id = window_next;
    apply_change(change, ok, exact);
    check(ok, $sformatf("change %0d rejected: %s", n, host.reason));
    if (windows.exists(id) && windows[id].grouped) begin
      grouped++;
      if (windows[id].exact) grouped_exact++;
    end
    if (n % 50 == 0) begin
      note($sformatf("change %0d of %0d, %0d over several in-place writes", n, changes, grouped));
      report_tree(InPlaceVrf);
    end
  end
  check(host.check_tree(InPlaceVrf) == "", host.check_tree(InPlaceVrf));
  sink_ready_percent = 100;
  wait_cycles(500);
  drain();
  note($sformatf(
       "%0d changes over several in-place writes, %0d of them in exact windows",
       grouped,
       grouped_exact
       ));
  check(grouped >= changes / 20, $sformatf(
        "only %0d of %0d changes rewrote several buckets in place", grouped, changes));
endtask
`else
"in_place_defaults": test_in_place_defaults();
"in_place_churn": test_in_place_churn();
`endif
