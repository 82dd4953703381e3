// Table shapes at capacity

// Generator state, apart from $urandom so that a shape depends on its seed only
longint unsigned shape_state = 64'h9e37_79b9_7f4a_7c15;

function automatic void shape_seed(longint unsigned seed);
  shape_state = (seed + 64'd1) * 64'h9e37_79b9_7f4a_7c15;
  if (shape_state == 0) shape_state = 64'd1;
endfunction

// Draw 32 bits with xorshift64*
function automatic logic [31:0] shape_random();
  longint unsigned mixed;
  shape_state ^= shape_state >> 12;
  shape_state ^= shape_state << 25;
  shape_state ^= shape_state >> 27;
  mixed = shape_state * 64'h2545_f491_4f6c_dd1d;
  return mixed[63:32];
endfunction

function automatic int unsigned shape_range(int unsigned low, int unsigned high);
  return low + shape_random() % (high - low + 1);
endfunction

function automatic addr_t shape_addr();
  return {shape_random(), shape_random(), shape_random(), shape_random()};
endfunction

// Prefix of a given length inside a parent prefix
function automatic addr_t shape_below(addr_t parent, int unsigned parent_length,
                                      int unsigned length);
  addr_t value;
  value = mask_addr(parent, parent_length) | (shape_addr() & ~prefix_mask(parent_length));
  return mask_addr(value, length);
endfunction

// Pick from a list with a heavy head, as a few holders announce most more-specifics
function automatic int unsigned shape_skewed(int unsigned count);
  real u;
  u = real'(shape_random()) / 4294967296.0;
  return int'($floor(real'(count) * u * u * u)) % count;
endfunction

function automatic hop_t shape_hop();
  return NextHopWidth'(shape_random());
endfunction

// Shape tables, one per VRF
cay_route_table shape_tables[int unsigned];
string shape_name;

// Public table: length groups and their shares in tenths of a per cent
typedef struct {
  int unsigned low;
  int unsigned high;
  int unsigned share;
} shape_group_t;

localparam int unsigned PublicGroups = 17;

function automatic shape_group_t public_group(int unsigned g);
  case (g)
    0: return '{0, 27, 5};
    1: return '{28, 31, 20};
    2: return '{29, 29, 30};
    3: return '{32, 32, 110};
    4: return '{33, 35, 20};
    5: return '{36, 36, 40};
    6: return '{37, 39, 20};
    7: return '{40, 40, 80};
    8: return '{41, 43, 20};
    9: return '{42, 42, 20};
    10: return '{44, 44, 80};
    11: return '{45, 45, 20};
    12: return '{46, 46, 30};
    13: return '{47, 47, 30};
    14: return '{48, 48, 450};
    15: return '{49, 64, 20};
    default: return '{65, 128, 5};
  endcase
endfunction

// Length of a group; /28 to /31 leaves out /29, and /41 to /43 leaves out /42
function automatic int unsigned public_length(int unsigned g);
  shape_group_t group;
  int unsigned  length;
  group = public_group(g);
  if (g == 1) begin
    length = shape_range(0, 2);
    return length == 0 ? 28 : 29 + length;
  end
  if (g == 8) return shape_random() % 2 ? 41 : 43;
  if (g == 0) return shape_random() % 4 == 0 ? shape_range(8, 19) : shape_range(20, 27);
  if (g == 16) begin
    length = shape_random() % 8;
    if (length < 3) return 128;
    if (length < 5) return shape_range(112, 127);
    return shape_range(65, 111);
  end
  return shape_range(group.low, group.high);
endfunction

// Registry blocks that hold every public route
function automatic addr_t public_block(output int unsigned length);
  int unsigned pick;
  pick   = shape_random() % 16;
  length = 12;
  case (pick)
    0, 1, 2: begin
      length = 16;
      return 128'h2001 << 112;
    end
    3, 4: return 128'h2400 << 112;
    5, 6, 7: return 128'h2600 << 112;
    8: return 128'h2800 << 112;
    9, 10, 11, 12: return 128'h2a00 << 112;
    13: return 128'h2c00 << 112;
    default: begin
      length = 20;
      return (128'h2001_0 << 108) | (addr_t'(shape_range(1, 15)) << 108);
    end
  endcase
endfunction

// One VRF in the length mix, more-specifics clustered under allocations, deaggregated
// blocks and unannounced assignment blocks, so that many /48s share a /32
function automatic cay_route_table shape_public(int unsigned count);
  cay_route_table table_out;
  int unsigned want[PublicGroups];
  int unsigned total;
  route_t allocations[$];
  route_t blocks[$];
  route_t by_length[int unsigned][$];
  table_out = new();

  // Routes per group, the rest to /48
  total = 0;
  for (int unsigned g = 0; g < PublicGroups; g++) begin
    want[g] = count * public_group(g).share / 1000;
    total += want[g];
  end
  want[14] += count - total;

  // Unannounced assignment blocks (/29 to /32) for independent /48s
  for (int unsigned i = 0; i < 1 + count / 256; i++) begin
    route_t block;
    int unsigned block_length;
    addr_t base;
    base = public_block(block_length);
    block.length = shape_range(29, 32);
    block.prefix = shape_below(base, block_length, block.length);
    block.next_hop = '0;
    blocks.push_back(block);
  end

  // Shorter routes, ::/0 among them, and then the allocations
  table_out.add('0, 0, shape_hop());
  for (int unsigned g = 0; g < 4; g++) begin
    int unsigned target;
    target = table_out.size() + want[g] - (g == 0 ? 1 : 0);
    while (table_out.size() < target) begin
      route_t route;
      int unsigned block_length;
      addr_t base;
      base = public_block(block_length);
      route.length = public_length(g);
      route.prefix = route.length <= block_length ? mask_addr(base, route.length) :
          shape_below(base, block_length, route.length);
      route.next_hop = shape_hop();
      if (table_out.has(route.prefix, route.length)) continue;
      table_out.add(route.prefix, route.length, route.next_hop);
      if (route.length >= 28) allocations.push_back(route);
    end
  end
  allocations.shuffle();

  // More-specifics by rising length, each under an allocation, a block or a shorter one
  for (int unsigned g = 4; g < PublicGroups; g++) begin
    int unsigned target;
    target = table_out.size() + want[g];
    while (table_out.size() < target) begin
      route_t route;
      route_t parent;
      int unsigned pick;
      route.length = public_length(g);
      pick = shape_random() % 100;
      parent = allocations[shape_skewed(allocations.size())];
      if (route.length > 64) begin
        int unsigned from;
        from = shape_range(48, 64);
        if (by_length.exists(from) && by_length[from].size() != 0)
          parent = by_length[from][shape_random()%by_length[from].size()];
      end else if (pick < 30 && route.length > 33) begin
        int unsigned from;
        from = route.length - shape_range(1, route.length - 33 < 16 ? route.length - 33 : 16);
        if (by_length.exists(from) && by_length[from].size() != 0)
          parent = by_length[from][shape_skewed(by_length[from].size())];
      end else if (pick < 50) parent = blocks[shape_skewed(blocks.size())];
      if (parent.length >= route.length) continue;
      route.prefix   = shape_below(parent.prefix, parent.length, route.length);
      route.next_hop = shape_hop();
      if (table_out.has(route.prefix, route.length)) continue;
      table_out.add(route.prefix, route.length, route.next_hop);
      by_length[route.length].push_back(route);
    end
  end
  return table_out;
endfunction

// Small VRF of random routes, /16 to /64
function automatic cay_route_table shape_small(int unsigned count);
  cay_route_table table_out;
  table_out = new();
  while (table_out.size() < count) begin
    int unsigned length;
    length = shape_range(16, 64);
    table_out.add(mask_addr(shape_addr(), length), length, shape_hop());
  end
  return table_out;
endfunction

// Data-centre VRF: /64 subnets in one /48 site, each with /128 hosts and its own route
function automatic cay_route_table shape_hosts(int unsigned vrf, int unsigned subnets,
                                               int unsigned hosts);
  cay_route_table table_out;
  addr_t site;
  bit used[int unsigned];
  table_out = new();
  site = mask_addr(shape_addr(), 48);
  site[AddrWidth-1-:16] = 16'hfd00 | 16'(vrf);
  while (used.size() < subnets) begin
    int unsigned subnet_id;
    addr_t subnet;
    int unsigned filled;
    subnet_id = shape_random() & 16'hffff;
    if (used.exists(subnet_id)) continue;
    used[subnet_id] = 1'b1;
    subnet = site | (addr_t'(subnet_id) << 64);
    table_out.add(subnet, 64, shape_hop());
    filled = table_out.size();
    while (table_out.size() < filled + hosts)
    table_out.add(subnet | addr_t'({shape_random(), shape_random()}), 128, shape_hop());
  end
  return table_out;
endfunction

// Hosts that each sit alone in a /64
function automatic cay_route_table shape_isolated(int unsigned count);
  cay_route_table table_out;
  bit used[longint unsigned];
  table_out = new();
  while (table_out.size() < count) begin
    longint unsigned net;
    net = {shape_random(), shape_random()};
    net[63:32] = 32'h2001_0db8;
    if (used.exists(net)) continue;
    used[net] = 1'b1;
    table_out.add({net, shape_random(), shape_random()}, 128, shape_hop());
  end
  return table_out;
endfunction

// Every length on one address, and the sibling at each length
function automatic cay_route_table shape_nesting(addr_t address);
  cay_route_table table_out;
  table_out = new();
  for (int unsigned length = 0; length <= AddrWidth; length++) begin
    table_out.add(address, length, shape_hop());
    if (length > 0) begin
      addr_t sibling;
      sibling = address;
      sibling[AddrWidth-length] = ~sibling[AddrWidth-length];
      table_out.add(sibling, length, shape_hop());
    end
  end
  return table_out;
endfunction

// Build the tables of a shape: public, hosts, isolated or nesting
function automatic void shape_build(string name, int unsigned size, int unsigned vrfs,
                                    longint unsigned seed);
  shape_tables.delete();
  shape_name = name;
  shape_seed(seed);
  case (name)
    "public": begin
      shape_tables[0] = shape_public(size);
      for (int unsigned vrf = 1; vrf <= vrfs; vrf++) shape_tables[vrf] = shape_small(16);
    end
    "hosts":
    for (int unsigned vrf = 0; vrf < vrfs; vrf++) shape_tables[vrf] = shape_hosts(vrf, size, 64);
    "isolated": shape_tables[0] = shape_isolated(size);
    "nesting": shape_tables[0] = shape_nesting(shape_addr());
    default: fail($sformatf("unknown shape %s", name));
  endcase
endfunction

// Routes of a shape per length group, as generated
function automatic void shape_report();
  int unsigned per_length[AddrWidth+1];
  longint unsigned total;
  string text;
  total = 0;
  foreach (per_length[l]) per_length[l] = 0;
  foreach (shape_tables[vrf]) begin
    total += shape_tables[vrf].size();
    foreach (per_length[l]) per_length[l] += shape_tables[vrf].per_length[l];
  end
  note($sformatf("shape %s: %0d VRFs, %0d routes", shape_name, shape_tables.size(), total));
  text = "";
  foreach (per_length[l])
  if (per_length[l] != 0) text = {text, $sformatf(" /%0d:%0d", l, per_length[l])};
  note($sformatf("shape %s lengths:%s", shape_name, text));
endfunction
