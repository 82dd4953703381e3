// Raw rules and reference model

typedef struct {
  logic [127:0] addr;
  int unsigned  len;
} cay_prefix_t;

// Mask of the first len bits
function automatic logic [127:0] prefix_mask(int unsigned len);
  if (len == 0) return '0;
  return ~128'd0 << (128 - len);
endfunction

function automatic cay_prefix_t make_prefix(logic [127:0] addr, int unsigned len);
  cay_prefix_t p;
  p.addr = addr & prefix_mask(len);
  p.len  = len;
  return p;
endfunction

function automatic bit prefix_covers(cay_prefix_t p, logic [127:0] addr);
  return ((addr ^ p.addr) & prefix_mask(p.len)) == '0;
endfunction

function automatic bit prefix_equal(cay_prefix_t a, cay_prefix_t b);
  return a.len == b.len && a.addr == b.addr;
endfunction

// Text by a condition, without the padding that a ternary of literals gets
function automatic string text_if(bit condition, string yes, string no);
  if (condition) return yes;
  return no;
endfunction

// Prefix key, length first
function automatic logic [135:0] prefix_key(cay_prefix_t p);
  return {8'(p.len), p.addr};
endfunction

function automatic cay_prefix_t prefix_from_key(logic [135:0] k);
  cay_prefix_t p;
  p.len  = k[135:128];
  p.addr = k[127:0];
  return p;
endfunction

function automatic string prefix_string(cay_prefix_t p);
  string s = "";
  for (int g = 7; g >= 0; g--) begin
    s = {s, $sformatf("%0h", p.addr[16*g+:16])};
    if (g != 0) s = {s, ":"};
  end
  return $sformatf("%s/%0d", s, p.len);
endfunction

class cay_raw_rule;
  bit          valid;
  cay_prefix_t src;
  cay_prefix_t dst;
  bit [15:0]   sport_lo;
  bit [15:0]   sport_hi;
  bit [15:0]   dport_lo;
  bit [15:0]   dport_hi;
  bit [7:0]    next_hdr_value;
  bit [7:0]    next_hdr_mask;
  bit [7:0]    tcp_flags_value;
  bit [7:0]    tcp_flags_mask;
  bit [5:0]    dscp_value;
  bit [5:0]    dscp_mask;
  bit [9:0]    vrf_value;
  bit [9:0]    vrf_mask;
  bit [63:0]   action;

  // Default matches every key
  function new();
    valid    = 1'b1;
    src      = make_prefix('0, 0);
    dst      = make_prefix('0, 0);
    sport_lo = 16'h0000;
    sport_hi = 16'hffff;
    dport_lo = 16'h0000;
    dport_hi = 16'hffff;
  endfunction

  function bit matches_key(cay_acl_pkg::cay_key_t key);
    if (!valid) return 1'b0;
    if (!prefix_covers(src, key.src_addr)) return 1'b0;
    if (!prefix_covers(dst, key.dst_addr)) return 1'b0;
    if (key.src_port < sport_lo || key.src_port > sport_hi) return 1'b0;
    if (key.dst_port < dport_lo || key.dst_port > dport_hi) return 1'b0;
    if (((key.next_hdr ^ next_hdr_value) & next_hdr_mask) != 0) return 1'b0;
    if (((key.tcp_flags ^ tcp_flags_value) & tcp_flags_mask) != 0) return 1'b0;
    if (((key.dscp ^ dscp_value) & dscp_mask) != 0) return 1'b0;
    if (((key.vrf ^ vrf_value) & vrf_mask) != 0) return 1'b0;
    return 1'b1;
  endfunction

  function cay_raw_rule clone();
    cay_raw_rule r = new();
    r.valid           = valid;
    r.src             = src;
    r.dst             = dst;
    r.sport_lo        = sport_lo;
    r.sport_hi        = sport_hi;
    r.dport_lo        = dport_lo;
    r.dport_hi        = dport_hi;
    r.next_hdr_value  = next_hdr_value;
    r.next_hdr_mask   = next_hdr_mask;
    r.tcp_flags_value = tcp_flags_value;
    r.tcp_flags_mask  = tcp_flags_mask;
    r.dscp_value      = dscp_value;
    r.dscp_mask       = dscp_mask;
    r.vrf_value       = vrf_value;
    r.vrf_mask        = vrf_mask;
    r.action          = action;
    return r;
  endfunction

  // Compare all but the prefixes
  function bit same_fields(cay_raw_rule other);
    return sport_lo == other.sport_lo && sport_hi == other.sport_hi &&
        dport_lo == other.dport_lo && dport_hi == other.dport_hi &&
        ((next_hdr_value & next_hdr_mask) == (other.next_hdr_value & other.next_hdr_mask)) &&
        next_hdr_mask == other.next_hdr_mask &&
        ((tcp_flags_value & tcp_flags_mask) == (other.tcp_flags_value & other.tcp_flags_mask)) &&
        tcp_flags_mask == other.tcp_flags_mask &&
        ((dscp_value & dscp_mask) == (other.dscp_value & other.dscp_mask)) &&
        dscp_mask == other.dscp_mask &&
        ((vrf_value & vrf_mask) == (other.vrf_value & other.vrf_mask)) &&
        vrf_mask == other.vrf_mask && action == other.action;
  endfunction

  function bit same_rule(cay_raw_rule other);
    return same_fields(other) && prefix_equal(src, other.src) && prefix_equal(dst, other.dst);
  endfunction

  function string sprint();
    return $sformatf(
        "%s src %s dst %s sport %0d-%0d dport %0d-%0d nh %02h/%02h flags %02h/%02h dscp %02h/%02h vrf %03h/%03h action %016h",
        valid ? "valid" : "invalid", prefix_string(src), prefix_string(dst), sport_lo, sport_hi,
        dport_lo, dport_hi, next_hdr_value, next_hdr_mask, tcp_flags_value, tcp_flags_mask,
        dscp_value, dscp_mask, vrf_value, vrf_mask, action);
  endfunction
endclass

class cay_rule_set;
  cay_raw_rule rules[cay_acl_pkg::RuleCount];
  bit [63:0]   default_action;

  // Extra referenced prefixes per direction
  cay_prefix_t extra_prefixes[2][$];

  // Class table, modelled only with classes_on
  bit classes_on;
  cay_acl_pkg::cay_class_entry_t classes[cay_acl_pkg::ClassCount];
  logic [cay_acl_pkg::BankCount-1:0] default_mask;

  function new();
    classes_on = 1'b0;
    foreach (classes[k]) classes[k] = '0;
    default_mask = '1;
  endfunction

  function bit has(int unsigned index);
    return rules[index] != null && rules[index].valid;
  endfunction

  // Bank mask of a key
  function logic [cay_acl_pkg::BankCount-1:0] bank_mask(cay_acl_pkg::cay_key_t key);
    if (!classes_on) return '1;
    foreach (classes[k]) begin
      if (classes[k].valid && ((key.vrf ^ classes[k].vrf_value) & classes[k].vrf_care) == 0 &&
          ((key.next_hdr ^ classes[k].next_hdr_value) & classes[k].next_hdr_care) == 0)
        return classes[k].bank_mask;
    end
    return default_mask;
  endfunction

  function cay_rule_set clone();
    cay_rule_set s = new();
    s.default_action = default_action;
    s.extra_prefixes[0] = extra_prefixes[0];
    s.extra_prefixes[1] = extra_prefixes[1];
    s.classes_on = classes_on;
    s.classes = classes;
    s.default_mask = default_mask;
    for (int i = 0; i < cay_acl_pkg::RuleCount; i++) begin
      if (rules[i] != null) s.rules[i] = rules[i].clone();
    end
    return s;
  endfunction

  function int unsigned count();
    int unsigned n = 0;
    for (int i = 0; i < cay_acl_pkg::RuleCount; i++) if (has(i)) n++;
    return n;
  endfunction
endclass

class cay_ref_model;
  function cay_acl_pkg::cay_result_t predict(cay_rule_set set, cay_acl_pkg::cay_key_t key, bit epoch);
    cay_acl_pkg::cay_result_t r;
    logic [cay_acl_pkg::BankCount-1:0] mask;
    r.tag    = key.tag;
    r.hit    = 1'b0;
    r.rule   = '0;
    r.action = set.default_action;
    r.epoch  = epoch;
    mask     = set.bank_mask(key);
    for (int i = 0; i < cay_acl_pkg::RuleCount; i++) begin
      if (!mask[i/cay_acl_pkg::BankEntries]) continue;
      if (set.rules[i] != null && set.rules[i].matches_key(key)) begin
        r.hit    = 1'b1;
        r.rule   = cay_acl_pkg::RuleIndexWidth'(i);
        r.action = set.rules[i].action;
        return r;
      end
    end
    return r;
  endfunction
endclass
