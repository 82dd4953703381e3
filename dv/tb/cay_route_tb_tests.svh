// Top-level tests

task automatic traffic_start(int unsigned vrfs[$], int unsigned gap_percent,
                             int unsigned ready_percent);
  source_vrfs = vrfs;
  source_gap_percent = gap_percent;
  sink_ready_percent = ready_percent;
  source_refresh();
  source_on = 1'b1;
endtask

// Edge addresses of a few routes of each VRF, sent before the random keys
function automatic void send_edges(int unsigned vrf, int unsigned count);
  route_t list[$];
  if (!ref_model.tables.exists(vrf)) return;
  ref_model.tables[vrf].list(list);
  list.shuffle();
  foreach (list[i]) begin
    if (i >= count) break;
    for (int unsigned how = 0; how < 4; how++)
    send_key(vrf, address_near(list[i].prefix, list[i].length, how));
  end
endfunction

// Route bucket that holds a route, for the report
function automatic int bucket_pivot_of(int unsigned vrf, addr_t prefix, int unsigned length);
  if (!host.trees.exists(vrf)) return -1;
  foreach (host.trees[vrf].buckets[key]) begin
    cay_route_bucket bucket;
    bucket = host.trees[vrf].buckets[key];
    if (bucket.level != LevelRoute) continue;
    foreach (bucket.routes[i])
    if (bucket.routes[i].length == length && bucket.routes[i].prefix == mask_addr(
            prefix, length
        ) && (length >= bucket.pivot))
      return bucket.pivot;
  end
  return -1;
endfunction

function automatic int unsigned root_entries(int unsigned vrf);
  return host.trees[vrf].root.entry_count();
endfunction

// Small VRFs at every start level
task automatic load_level_shapes(bit with_level1);
  cay_route_table shapes[5];
  bit ok;
  shapes[1] = new();
  shapes[1].add('0, 0, 16'd10);
  shapes[1].add(128'h2001_0db8 << 96, 32, 16'd11);
  shapes[1].add(128'h2001_0db8_0001_0002 << 64, 64, 16'd12);
  shapes[1].add(128'h2001_0db8_8000 << 80, 33, 16'd13);
  shapes[2] = make_table(200, 4, 64, 1000);
  shapes[2].add(128'h2001_0db8_0001_0002_0000_0000_0000_0001, 128, 16'd20);
  shapes[2].add(128'h2001_0db8_0001_0002_0000_0000_0000_0000, 100, 16'd21);
  shapes[2].add(128'h2001_0db8_0001_0003_0000_0000_0000_0000, 65, 16'd22);
  shapes[3] = make_host_clusters(2, 24, 112, 2000);
  shapes[4] = make_host_clusters(50, 24, 112, 3000);
  for (int unsigned vrf = 1; vrf <= (with_level1 ? 4 : 3); vrf++) begin
    vrf_load(vrf, shapes[vrf], ok);
    report_tree(vrf);
    if (ok)
      check(host.trees[vrf].start_level == 5 - vrf, $sformatf(
            "vrf %0d starts at level %0d", vrf, host.trees[vrf].start_level));
    send_edges(vrf, 16);
  end
endtask

task automatic test_basic();
  int unsigned vrfs[$];
  vrfs = '{0, 1, 2, 3, 4, 9, 100, 1023};
  traffic_start(vrfs, 10, 70);
  load_level_shapes(1'b1);
  note($sformatf(
       "route /128 sits in a bucket with pivot %0d, the /100 in one with pivot %0d, the /65 in one with pivot %0d",
       bucket_pivot_of(
           2, 128'h2001_0db8_0001_0002_0000_0000_0000_0001, 128
       ),
       bucket_pivot_of(
           2, 128'h2001_0db8_0001_0002_0000_0000_0000_0000, 100
       ),
       bucket_pivot_of(
           2, 128'h2001_0db8_0001_0003_0000_0000_0000_0000, 65
       )
       ));
  check(bucket_pivot_of(2, 128'h2001_0db8_0001_0002_0000_0000_0000_0001, 128) == 64,
        "the /128 route is not at P + 64 of its bucket");
  // Reject a change that finds no free bucket, and leave everything as it was
  begin
    longint unsigned commands_before;
    int unsigned routes_before;
    bit ok;
    host.limit[LevelRoute] = host.used[LevelRoute];
    commands_before = slot_commands + data_writes;
    routes_before = ref_model.tables[4].size();
    route_announce(4, '0, 1, 16'd55, ok);
    note($sformatf(
         "change without a free route bucket: %0s (%0s)", ok ? "accepted" : "rejected", host.reason
         ));
    check(!ok, "a change with no free route bucket was not rejected");
    check(slot_commands + data_writes == commands_before, "a rejected change sent commands");
    check(ref_model.tables[4].size() == routes_before && !host.routes[4].has('0, 1),
          "a rejected change altered the route set");
    host.limit[LevelRoute] = RouteBuckets;
  end
  for (int unsigned vrf = 0; vrf <= 4; vrf++) begin
    send_key(vrf, '0);
    send_key(vrf, '1);
    send_edges(vrf, 40);
  end
  wait_cycles(4000);
  drain();
endtask

// Build tables in software until the level-3 start bucket is full
function automatic cay_route_table full_upper_table(output route_t next_route);
  for (int attempt = 0; attempt < 8; attempt++) begin
    route_t candidates[$];
    cay_route_host probe;
    cay_route_table trial;
    cay_route_tree tree;
    int low;
    int high;
    addr_t bases[4];
    foreach (bases[i]) bases[i] = random_prefix(32, '0, 0);
    for (int i = 0; i < 2000; i++) begin
      route_t route;
      route.length   = $urandom_range(3) == 0 ? $urandom_range(33, 47) : 48;
      route.prefix   = random_prefix(route.length, bases[$urandom_range(3)], 32);
      route.next_hop = NextHopWidth'($urandom());
      candidates.push_back(route);
    end
    probe = new();
    low   = 24;
    high  = candidates.size();
    while (low + 1 < high) begin
      int middle;
      middle = (low + high) / 2;
      trial  = new();
      for (int i = 0; i < middle; i++)
      trial.add(candidates[i].prefix, candidates[i].length, candidates[i].next_hop);
      tree = probe.build(trial);
      if (tree != null && tree.start_level >= 3) low = middle;
      else high = middle;
    end
    trial = new();
    for (int i = 0; i < low; i++)
    trial.add(candidates[i].prefix, candidates[i].length, candidates[i].next_hop);
    tree = probe.build(trial);
    if (tree != null && tree.start_level == 3 && tree.root.entry_count() == UpperEntries) begin
      next_route = candidates[low];
      return trial;
    end
  end
  return null;
endfunction

task automatic test_full_buckets();
  int unsigned vrfs[$];
  cay_route_table single;
  cay_route_table upper;
  route_t extra;
  bit ok;
  vrfs = '{5, 6};
  traffic_start(vrfs, 0, 100);

  // Route-level start bucket with 23 routes, then its split
  single = new();
  while (single.size() < RouteEntries)
    single.add(random_prefix($urandom_range(16, 64), '0, 0), single.size() + 16,
               16'(single.size() + 100));
  vrf_load(5, single, ok, 1'b1);
  report_tree(5);
  check(host.trees[5].start_level == LevelRoute && root_entries(5) == RouteEntries, $sformatf(
        "vrf 5 start bucket holds %0d entries", root_entries(5)));
  source_refresh();
  send_edges(5, RouteEntries);
  wait_cycles(500);
  begin
    cay_route_change change;
    change = new();
    change.vrf = 5;
    change.announce(random_prefix(40, '0, 0), 40, 16'd999);
    apply_change(change, ok, 1'b1);
  end
  report_tree(5);
  check(ok && host.trees[5].start_level == 3, "vrf 5 did not split into level 3");
  send_edges(5, 24);
  wait_cycles(500);

  // Level-3 start bucket with 46 entries, then its split
  upper = full_upper_table(extra);
  if (upper == null) begin
    fail("no table with a full level-3 start bucket found");
    return;
  end
  vrf_load(6, upper, ok, 1'b1);
  report_tree(6);
  check(root_entries(6) == UpperEntries, $sformatf(
        "vrf 6 start bucket holds %0d entries", root_entries(6)));
  send_edges(6, 60);
  wait_cycles(1000);
  begin
    cay_route_change change;
    change = new();
    change.vrf = 6;
    change.announce(extra.prefix, extra.length, extra.next_hop);
    apply_change(change, ok, 1'b1);
  end
  report_tree(6);
  check(ok && host.trees[6].start_level == 2, "vrf 6 did not split into level 2");
  send_edges(6, 60);
  wait_cycles(1000);
  drain();
endtask

task automatic test_withdraw_merge();
  int unsigned vrfs[$];
  route_t list[$];
  bit ok;
  vrfs = '{7, 8};
  traffic_start(vrfs, 0, 60);
  vrf_load(7, make_table(120, 2, 128, 500), ok);
  report_tree(7);
  check(host.trees[7].start_level <= 3, "vrf 7 starts at the route level");
  ref_model.tables[7].list(list);
  list.shuffle();
  foreach (list[i]) begin
    route_withdraw(7, list[i].prefix, list[i].length, ok);
    check(ok, "withdraw rejected");
    send_key(7, address_near(list[i].prefix, list[i].length, 0));
    send_key(7, address_near(list[i].prefix, list[i].length, 1));
    if (i % 20 == 0) report_tree(7);
  end
  report_tree(7);
  check(host.trees[7].start_level == LevelRoute && root_entries(7) == 0,
        "vrf 7 did not merge back into one empty route bucket");
  vrf_remove(7);
  wait_cycles(300);
  drain();
endtask

task automatic test_short_route();
  int unsigned vrfs[$];
  cay_route_table table_in;
  bit ok;
  vrfs = '{8};
  traffic_start(vrfs, 0, 80);
  table_in = new();
  while (table_in.size() < 700) begin
    int unsigned length;
    length = $urandom_range(3) == 0 ? $urandom_range(33, 47) : 48;
    table_in.add(random_prefix(length, 128'h2001_0db8 << 96, 32), length,
                 NextHopWidth'($urandom()));
  end
  vrf_load(8, table_in, ok);
  report_tree(8);
  wait_cycles(500);
  route_announce(8, 128'h2000 << 112, 8, 16'd800, ok);
  check(ok, "short route rejected");
  note($sformatf("short route added with %0d bucket writes", host.bucket_writes_max));
  wait_cycles(300);
  route_announce(8, 128'h2000 << 112, 8, 16'd801, ok);
  wait_cycles(300);
  route_announce(8, '0, 0, 16'd802, ok);
  wait_cycles(300);
  route_withdraw(8, 128'h2000 << 112, 8, ok);
  wait_cycles(300);
  route_withdraw(8, '0, 0, ok);
  wait_cycles(300);
  drain();
endtask

task automatic test_vrf_replace();
  int unsigned vrfs[$];
  cay_route_table first;
  cay_route_table second;
  route_t both[$];
  route_t more[$];
  bit ok;
  vrfs = '{9};
  traffic_start(vrfs, 0, 100);
  first  = make_table(800, 4, 128, 100);
  second = make_table(800, 4, 64, 20000);
  vrf_load(9, first, ok, 1'b1);
  report_tree(9);
  for (int round = 0; round < 3; round++) begin
    first.list(both);
    second.list(more);
    foreach (more[i]) both.push_back(more[i]);
    wait_cycles(200);
    source_pool[9] = both;
    vrf_load(9, round % 2 == 0 ? second : first, ok, 1'b1);
    report_tree(9);
  end
  wait_cycles(200);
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
endtask

task automatic test_churn_small();
  int unsigned vrfs[$];
  int unsigned changes;
  bit ok;
  changes = 300;
  void'($value$plusargs("CHANGES=%d", changes));
  vrfs = '{10, 10, 10, 11, 12};
  traffic_start(vrfs, 0, 75);
  vrf_load(10, make_table(3000, 8, 128, 0), ok);
  vrf_load(11, make_table(30, 1, 64, 5000), ok);
  report_tree(10);
  report_tree(11);
  for (int unsigned n = 0; n < changes; n++) begin
    cay_route_change change;
    route_t pool[$];
    int unsigned kind;
    int unsigned vrf;
    vrf = $urandom_range(4) == 0 ? 11 : 10;
    change = new();
    change.vrf = vrf;
    ref_model.tables[vrf].list(pool);
    kind = $urandom_range(9);
    if (kind < 4 || pool.size() == 0) begin
      int unsigned length;
      route_t near;
      int unsigned pick;
      near = pool.size() ? pool[$urandom_range(pool.size()-1)] : '{default: 0};
      pick = $urandom_range(99);
      length = pick < 2 ? $urandom_range(1, 20) :
          pick < 10 ? $urandom_range(65, 128) : $urandom_range(24, 64);
      if (vrf == 11 && length > 64) length = 64;
      change.announce(random_prefix(length, near.prefix, near.length < length ? near.length : 16),
                      length, NextHopWidth'($urandom()));
    end else if (kind < 8) begin
      route_t gone;
      gone = pool[$urandom_range(pool.size()-1)];
      change.withdraw(gone.prefix, gone.length);
    end else begin
      route_t moved;
      moved = pool[$urandom_range(pool.size()-1)];
      change.announce(moved.prefix, moved.length, NextHopWidth'($urandom()));
    end
    foreach (change.keys[i])
    for (int unsigned how = 0; how < 2; how++)
    send_key(
        vrf, address_near(
        change.keys[i][AddrWidth-1:0], change.keys[i][AddrWidth+:LengthWidth], $urandom_range(7)));
    apply_change(change, ok);
    if (n % 50 == 0) begin
      note($sformatf("change %0d of %0d", n, changes));
      report_tree(10);
    end
  end
  drain();
  note($sformatf(
       "bucket writes per change: mean %0.2f, max %0d over %0d changes",
       real'(host.bucket_writes) / real'(host.changes_planned),
       host.bucket_writes_max,
       host.changes_planned
       ));
endtask

// Staged image that passes the form check at every level
function automatic image_t any_level_image();
  image_t image;
  cay_route_entry_t entry;
  image = '0;
  for (int unsigned e = 0; e < UpperEntries; e++) begin
    entry.length = EmptyLength;
    entry.suffix = {$urandom(), $urandom()};
    entry.payload = e == RouteEntries ? '0 : PayloadWidth'($urandom());
    image[88*e+:88] = entry;
  end
  entry.length = '0;
  entry.suffix = '0;
  entry.payload = 16'd5;
  image[0+:88] = entry;
  image[88*UpperEntries+:8] = '0;
  return image;
endfunction

task automatic test_throughput();
  int unsigned vrfs[$];
  longint unsigned start_cycle;
  longint unsigned start_keys;
  longint unsigned start_low;
  longint unsigned window;
  longint unsigned accepted;
  longint unsigned low;
  int unsigned slots;
  real rate;
  image_t image;
  bit ok;
  vrfs = '{0, 1, 2, 3};
  load_level_shapes(1'b0);
  traffic_start(vrfs, 0, 100);
  axi_valid_gap_percent = 0;
  axi_bready_percent = 100;
  axi_rready_percent = 100;
  wait_cycles(200);

  // No updates: every cycle takes a key
  window = 10240;
  start_cycle = cycle;
  start_keys = keys_accepted;
  wait_cycles(window);
  accepted = keys_accepted - start_keys;
  rate = real'(accepted) / real'(window);
  note($sformatf(
       "throughput without updates: %0d keys in %0d cycles, %0.4f keys per cycle",
       accepted,
       window,
       rate
       ));
  check(accepted == window, "fewer than 1.0 keys per cycle without updates");

  // One slot command every 64 cycles, to every table in turn
  image = any_level_image();
  stage_image(1, image);
  engine_wait_idle();
  slots = 0;
  start_cycle = cycle;
  start_keys = keys_accepted;
  start_low = ready_low_cycles;
  window = 64 * 200;
  for (int unsigned n = 0; n < 200; n++) begin
    while (cycle < start_cycle + 64 * n) @(posedge clk);
    case (n % 8)
      0: cmd_write_bucket(1, host.free_list[1][0]);
      1: cmd_write_bucket(2, host.free_list[2][0]);
      2: cmd_write_bucket(3, host.free_list[3][0]);
      3: cmd_write_bucket(4, host.free_list[4][0]);
      4: cmd_write_vrf(1, 1'b1, host.trees[1].start_level, host.trees[1].root.index);
      5: cmd_read_bucket(host.trees[2].start_level, host.trees[2].root.index);
      6: cmd_read_vrf(2);
      default: cmd_write_vrf(700, 1'b0, 1, 0);
    endcase
    slots++;
  end
  while (cycle < start_cycle + window) @(posedge clk);
  accepted = keys_accepted - start_keys;
  low = ready_low_cycles - start_low;
  rate = real'(accepted) / real'(window);
  note($sformatf(
       "throughput with one slot command every 64 cycles: %0d keys in %0d cycles, %0.4f keys per cycle, %0d slot cycles for %0d commands",
       accepted,
       window,
       rate,
       low,
       slots
       ));
  check(rate >= 0.98, "below 0.98 keys per cycle with one slot command every 64 cycles");
  check(low + accepted == window, $sformatf(
        "%0d cycles took neither a key nor a slot", window - low - accepted));
  check(low <= slots && low + 1 >= slots, "slot cycles differ from the slot commands");
  engine_wait_idle();
  drain();
endtask

task automatic test_readback();
  int unsigned vrfs[$];
  int unsigned read_count[1:LevelRoute];
  vrfs = '{1, 2, 3, 4, 9};
  traffic_start(vrfs, 20, 80);
  load_level_shapes(1'b1);
  foreach (read_count[level]) read_count[level] = 0;
  for (int unsigned vrf = 1; vrf <= 4; vrf++) begin
    foreach (host.trees[vrf].buckets[key]) begin
      cay_route_bucket bucket;
      image_t seen;
      image_t want;
      int unsigned slot;
      bucket = host.trees[vrf].buckets[key];
      if (read_count[bucket.level] >= 6 && bucket != host.trees[vrf].root) continue;
      read_count[bucket.level]++;
      read_bucket(bucket.level, bucket.index, seen);
      slot = cay_route_memory::slot_of(bucket.level, bucket.index);
      want = host.memory.words[slot];
      if (seen != want)
        fail($sformatf(
             "READ_BUCKET level %0d index %0d differs from the image written%s",
             bucket.level,
             bucket.index,
             image_diff(
                 seen, want
             )
             ));
    end
  end
  for (int unsigned vrf = 0; vrf < 12; vrf++) begin
    logic [VrfEntryBits-1:0] entry;
    logic [VrfEntryBits-1:0] want;
    read_vrf(vrf, entry);
    want = host.memory.vrf.exists(vrf) ? host.memory.vrf[vrf] : '0;
    check(entry == want, $sformatf("READ_VRF %0d gave 0x%05h, written 0x%05h", vrf, entry, want));
    check(^entry == 1'b0, $sformatf("READ_VRF %0d parity odd", vrf));
  end
  note($sformatf(
       "read back %0d/%0d/%0d/%0d buckets per level and 12 VRF entries",
       read_count[1],
       read_count[2],
       read_count[3],
       read_count[4]
       ));
  drain();
endtask

function automatic string image_diff(image_t seen, image_t want);
  string text;
  int unsigned shown;
  text  = "";
  shown = 0;
  for (int unsigned k = 0; k < UpperWordBits / RegWidth; k++)
  if (seen[RegWidth*k+:RegWidth] != want[RegWidth*k+:RegWidth] && shown < 4) begin
    text = {
      text,
      $sformatf(
          " word %0d read 0x%08h written 0x%08h",
          k,
          seen[RegWidth*k+:RegWidth],
          want[RegWidth*k+:RegWidth]
      )
    };
    shown++;
  end
  return text;
endfunction

task automatic test_first_keys();
  int unsigned vrfs[$];
  int unsigned waited;
  logic [31:0] value;
  logic [1:0] resp;
  bit early;
  vrfs = '{0, 1, 5, 1023};
  source_vrfs = vrfs;
  sink_ready_percent = 100;
  source_on = 1'b1;
  axi_valid_gap_percent = 0;
  apply_reset();
  void'(axi_read_post(RegId));
  void'(axi_post(RegIrqEnable, 32'h3f));
  waited = 0;
  early  = 1'b0;
  @(negedge clk);
  while (!key_ready && waited < InitCycles) begin
    if (awready || wready || arready) early = 1'b1;
    @(negedge clk);
    waited++;
  end
  note($sformatf("key_ready_o rose %0d cycles after reset", waited));
  check(!early, "an AXI ready rose before key_ready_o");
  check(waited >= VrfCount, $sformatf(
        "key_ready_o rose after %0d cycles, before the VRF clear", waited));
  wait_cycles(3);
  check(awready && wready && arready || axi_write_answered != 0 || axi_read_answered != 0,
        "AXI readies still low after init");
  axi_wait_writes();
  while (axi_read_answered == 0) @(posedge clk);
  check(axi_read_data[0] == IdValue, $sformatf("ID read 0x%08h", axi_read_data[0]));
  axi_read(RegEngine, value, resp);
  check(value[EngineInitDoneBit], "ENGINE init done low");
  wait_cycles(500);
  drain();
  check(sb_status_count[StatusNoVrf] == sb_results && sb_results > 400, $sformatf(
        "%0d of %0d first keys NO_VRF", sb_status_count[StatusNoVrf], sb_results));
endtask
