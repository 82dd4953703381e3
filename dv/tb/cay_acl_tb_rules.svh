// Rule sets and key generation

  function automatic cay_rule_set empty_set(bit [63:0] default_action);
    cay_rule_set set = new();
    set.default_action = default_action;
    return set;
  endfunction

  function automatic logic [127:0] random128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic cay_raw_rule any_rule(bit [63:0] action);
    cay_raw_rule r = new();
    r.valid = 1'b1;
    r.src = make_prefix('0, 0);
    r.dst = make_prefix('0, 0);
    r.sport_lo = 16'd0;
    r.sport_hi = 16'hFFFF;
    r.dport_lo = 16'd0;
    r.dport_hi = 16'hFFFF;
    r.action = action;
    return r;
  endfunction

  function automatic bit [63:0] random_action();
    bit [63:0] action;
    action = {$urandom(), $urandom()};
    if (action == '0) action = 64'd1;
    return action;
  endfunction

  // Address inside a prefix, or just outside it
  function automatic logic [127:0] address_near(cay_prefix_t p, bit outside);
    logic [127:0] addr = random128();
    if (p.len == 0) return addr;
    addr = (addr & ~prefix_mask(p.len)) | p.addr;
    if (outside) addr[128-p.len] = ~addr[128-p.len];
    if ($urandom_range(7) == 0) addr = addr & prefix_mask(p.len);
    return addr;
  endfunction

  function automatic bit [15:0] port_near(bit [15:0] lo, bit [15:0] hi);
    case ($urandom_range(5))
      0: return lo;
      1: return hi;
      2: return (lo > 0) ? lo - 1 : lo;
      3: return (hi < 16'hFFFF) ? hi + 1 : hi;
      4: return (lo <= hi) ? 16'(lo + $urandom_range(hi - lo)) : lo;
      default: return 16'($urandom());
    endcase
  endfunction

  function automatic bit [9:0] ternary10(bit [9:0] value, bit [9:0] mask);
    return (value & mask) | (10'($urandom()) & ~mask);
  endfunction

  function automatic bit [7:0] ternary8(bit [7:0] value, bit [7:0] mask);
    return (value & mask) | (8'($urandom()) & ~mask);
  endfunction

  function automatic bit [5:0] ternary6(bit [5:0] value, bit [5:0] mask);
    return (value & mask) | (6'($urandom()) & ~mask);
  endfunction

  // Draw a key from the source rules
  function automatic cay_key_t make_key();
    cay_key_t k;
    cay_raw_rule r;
    bit outside;
    k.tag = next_tag++;
    if (source_rules.size() == 0 || $urandom_range(99) < source_random_percent) begin
      k.vrf = 10'($urandom_range(9));
      k.src_addr = random128();
      k.dst_addr = random128();
      k.next_hdr = ($urandom_range(1)) ? 8'd6 : 8'd17;
      k.src_port = 16'($urandom());
      k.dst_port = 16'($urandom());
      k.tcp_flags = 8'($urandom());
      k.dscp = 6'($urandom());
      return k;
    end
    r = source_rules[$urandom_range(source_rules.size() - 1)];
    outside = $urandom_range(99) < source_outside_percent;
    k.src_addr = address_near(r.src, outside && $urandom_range(1));
    k.dst_addr = address_near(r.dst, outside && $urandom_range(1));
    k.src_port = port_near(r.sport_lo, r.sport_hi);
    k.dst_port = port_near(r.dport_lo, r.dport_hi);
    k.vrf = ternary10(r.vrf_value, r.vrf_mask);
    k.next_hdr = ternary8(r.next_hdr_value, r.next_hdr_mask);
    k.tcp_flags = ternary8(r.tcp_flags_value, r.tcp_flags_mask);
    k.dscp = ternary6(r.dscp_value, r.dscp_mask);
    if (outside && $urandom_range(3) == 0) k.vrf = 10'($urandom());
    if (outside && $urandom_range(3) == 0) k.next_hdr = 8'($urandom());
    return k;
  endfunction

  // Draw keys from every valid rule of a set
  function automatic void source_from(cay_rule_set set, bit append = 1'b0);
    if (!append) source_rules.delete();
    foreach (set.rules[i]) begin
      if (set.rules[i] != null && set.rules[i].valid) source_rules.push_back(set.rules[i]);
    end
  endfunction

  // Prefix pool, nested under a few roots
  function automatic void prefix_pool(ref cay_prefix_t pool[$], input int unsigned roots,
                                      input int unsigned per_root);
    int unsigned lengths[] = '{16, 24, 32, 40, 48, 56, 64, 72, 96, 127, 128};
    pool.delete();
    for (int unsigned r = 0; r < roots; r++) begin
      logic [127:0] base = random128();
      base[127:112] = 16'h2001 + 16'(r);
      for (int unsigned i = 0; i < per_root; i++) begin
        int unsigned len = lengths[$urandom_range(lengths.size() - 1)];
        logic [127:0] addr = base;
        if (len > 32) addr = addr ^ (random128() & ~prefix_mask(32));
        pool.push_back(make_prefix(addr, len));
      end
    end
  endfunction

  // Distinct /32s with uneven numbers of /64s below them
  function automatic void shallow_pool(ref cay_prefix_t pool[$], input int unsigned total,
                                       input bit [15:0] top);
    pool.delete();
    for (int unsigned p = 0; pool.size() < total; p++) begin
      logic [127:0] base = {top, 16'(p), 96'd0};
      int unsigned children = (p * 37) % 120 + 1;
      pool.push_back(make_prefix(base, 32));
      for (int unsigned c = 0; c < children && pool.size() < total; c++)
        pool.push_back(make_prefix(base | {32'd0, 32'(c * 7919 + 1), 64'd0}, 64));
    end
  endfunction

  // Port bounds the build can express
  function automatic void pick_ports(output bit [15:0] lo, output bit [15:0] hi);
    int unsigned choice = $urandom_range(PortRangeEn ? 7 : 4);
    case (choice)
      0, 1: begin
        lo = 16'd0;
        hi = 16'hFFFF;
      end
      2: begin
        lo = 16'($urandom_range(1, 1023));
        hi = lo;
      end
      3: begin
        lo = 16'd1024;
        hi = 16'd2047;
      end
      4: begin
        lo = 16'd0;
        hi = 16'd255;
      end
      5: begin
        lo = 16'd1024;
        hi = 16'hFFFF;
      end
      6: begin
        lo = 16'd5000;
        hi = 16'd5100;
      end
      default: begin
        lo = 16'd0;
        hi = 16'd1023;
      end
    endcase
  endfunction

  // Random rule over the given pools
  function automatic cay_raw_rule random_rule(ref cay_prefix_t src_pool[$],
                                              ref cay_prefix_t dst_pool[$]);
    cay_raw_rule r = any_rule(random_action());
    if (SrcTrieEn && $urandom_range(3) != 0) r.src = src_pool[$urandom_range(src_pool.size() - 1)];
    if ($urandom_range(5) != 0) r.dst = dst_pool[$urandom_range(dst_pool.size() - 1)];
    pick_ports(r.sport_lo, r.sport_hi);
    pick_ports(r.dport_lo, r.dport_hi);
    if ($urandom_range(2) != 0) begin
      r.vrf_value = 10'($urandom_range(1, 3));
      r.vrf_mask  = 10'h3FF;
    end
    if ($urandom_range(1) != 0) begin
      r.next_hdr_value = ($urandom_range(1)) ? 8'd6 : 8'd17;
      r.next_hdr_mask  = 8'hFF;
    end
    if ($urandom_range(7) == 0) begin
      r.tcp_flags_value = 8'h02;
      r.tcp_flags_mask  = 8'h12;
    end
    if ($urandom_range(7) == 0) begin
      r.dscp_value = 6'd46;
      r.dscp_mask  = 6'h3F;
    end
    return r;
  endfunction

  // Random set at distinct random indices
  function automatic cay_rule_set random_set(int unsigned count, ref cay_prefix_t src_pool[$],
                                             ref cay_prefix_t dst_pool[$]);
    cay_rule_set set = empty_set(random_action());
    int unsigned placed = 0;
    while (placed < count) begin
      int unsigned index = $urandom_range(RuleCount - 1);
      if (set.rules[index] != null) continue;
      set.rules[index] = random_rule(src_pool, dst_pool);
      placed++;
    end
    return set;
  endfunction

  // Copy of a set with some rules removed and some added
  function automatic cay_rule_set mutate_set(cay_rule_set base, int unsigned removed,
                                             int unsigned added, ref cay_prefix_t src_pool[$],
                                             ref cay_prefix_t dst_pool[$]);
    cay_rule_set set = base.clone();
    int unsigned used[$];
    foreach (set.rules[i]) if (set.rules[i] != null && set.rules[i].valid) used.push_back(i);
    for (int unsigned n = 0; n < removed && used.size() > 0; n++) begin
      int unsigned pick = $urandom_range(used.size() - 1);
      set.rules[used[pick]] = null;
      used.delete(pick);
    end
    for (int unsigned n = 0; n < added;) begin
      int unsigned index = $urandom_range(RuleCount - 1);
      if (set.rules[index] != null || base.rules[index] != null) continue;
      set.rules[index] = random_rule(src_pool, dst_pool);
      n++;
    end
    set.default_action = random_action();
    return set;
  endfunction

  function automatic int unsigned rule_total(cay_rule_set set);
    int unsigned n = 0;
    foreach (set.rules[i]) if (set.rules[i] != null && set.rules[i].valid) n++;
    return n;
  endfunction
