// Key source, result sink and scoreboard

// Models
cay_route_host host;
cay_route_ref ref_model;

// Source controls
bit source_on = 1'b0;
int unsigned source_gap_percent = 0;
int unsigned source_withdraw_percent = 0;
int unsigned source_spread_percent = 0;
int unsigned source_vrfs[$];
route_t source_pool[int unsigned][$];
int unsigned source_pool_vrfs[$];
cay_route_key_t key_script[$];
logic [TagWidth-1:0] next_tag = '0;
bit key_scripted = 1'b0;

// Sink controls
int unsigned sink_ready_percent = 100;

// Source figures
longint unsigned source_withdrawn = 0;
longint unsigned source_changed = 0;
bit source_vrf_drawn[VrfCount];

initial begin
  void'($value$plusargs("SOURCE_WITHDRAW=%d", source_withdraw_percent));
  void'($value$plusargs("SOURCE_SPREAD=%d", source_spread_percent));
end

// Source and sink figures
longint unsigned keys_accepted = 0;
longint unsigned ready_low_cycles = 0;
longint unsigned results_taken = 0;

// Change windows
typedef struct {
  int unsigned id;
  longint unsigned opened;
  longint unsigned closed;
  bit open;
  bit exact;
  longint unsigned link_cycle;
  bit link_known;
  bit new_seen;
  longint unsigned new_first;
  longint unsigned old_last;
  int unsigned keys;
  int unsigned keys_old;
  int unsigned keys_new;
  bit grouped;
  int unsigned writes;
} window_t;

window_t windows[int unsigned];
int unsigned window_next = 1;
int unsigned window_current = 0;
bit window_switched[int unsigned][logic [VrfWidth+AddrWidth-1:0]];
longint unsigned slot_cycles[$];
bit key_ready_seen = 1'b0;

// Windows of several in-place writes: the last write of each word, the slot cycle of each
// write, and the first key of each write's group that got the new answer
int window_write_of[int unsigned][int unsigned];
longint unsigned window_write_cycle[int unsigned][int unsigned];
longint unsigned window_group_new[int unsigned][int unsigned];

// Expected results, in key order
typedef struct {
  cay_route_key_t key;
  longint unsigned accepted;
  answer_t old_answer;
  answer_t new_answer;
  int unsigned window;
  int group;
} expect_t;

typedef struct {
  expect_t expected;
  answer_t seen;
} deferred_t;

expect_t sb_queue[$];
deferred_t sb_deferred[int unsigned][$];

// Scoreboard figures and hooks
bit sb_accept_error = 1'b0;
longint unsigned sb_keys = 0;
longint unsigned sb_results = 0;
longint unsigned sb_status_count[4];
longint unsigned sb_latency_checked = 0;
longint unsigned sb_latency_max = 0;
longint unsigned sb_window_keys = 0;
longint unsigned sb_last_handshake = 0;
bit sb_any_handshake = 1'b0;
bit ready_history[longint unsigned];

function automatic void tb_init();
  host = new();
  ref_model = new();
  key_valid = 1'b0;
  key = '0;
  result_ready = 1'b0;
  awvalid = 1'b0;
  wvalid = 1'b0;
  arvalid = 1'b0;
  bready = 1'b0;
  rready = 1'b0;
  awaddr = '0;
  wdata = '0;
  araddr = '0;
  staged_forget();
endfunction

// Reload the source's routes from the reference
function automatic void source_refresh();
  source_pool.delete();
  source_pool_vrfs.delete();
  foreach (ref_model.tables[vrf]) begin
    route_t list[$];
    ref_model.tables[vrf].list(list);
    source_pool[vrf] = list;
    source_pool_vrfs.push_back(vrf);
  end
endfunction

function automatic void send_key(int unsigned vrf, addr_t addr);
  cay_route_key_t item;
  item.tag  = '0;
  item.vrf  = VrfWidth'(vrf);
  item.addr = addr;
  key_script.push_back(item);
endfunction

// Random key of the named VRFs, or with the spread knob of any VRF
function automatic cay_route_key_t draw_random_key();
  cay_route_key_t item;
  int unsigned vrf;
  if (source_spread_percent != 0 && $urandom_range(99) < source_spread_percent) begin
    if (source_pool_vrfs.size() != 0 && $urandom_range(1) == 0)
      vrf = source_pool_vrfs[$urandom_range(source_pool_vrfs.size()-1)];
    else vrf = $urandom_range(VrfCount - 1);
  end else vrf = source_vrfs.size() ? source_vrfs[$urandom_range(source_vrfs.size()-1)] : 0;
  item.vrf = VrfWidth'(vrf);
  if (source_pool.exists(vrf) && source_pool[vrf].size() != 0 && $urandom_range(9) != 0) begin
    route_t route;
    route = source_pool[vrf][$urandom_range(source_pool[vrf].size()-1)];
    item.addr = address_near(route.prefix, route.length, $urandom_range(7));
  end else item.addr = {$urandom(), $urandom(), $urandom(), $urandom()};
  item.tag = next_tag++;
  source_vrf_drawn[vrf] = 1'b1;
  return item;
endfunction

// Next key: scripted first, then drawn from the route set
function automatic cay_route_key_t draw_key();
  cay_route_key_t item;
  if (key_script.size() == 0) return draw_random_key();
  item = key_script.pop_front();
  item.tag = next_tag++;
  source_vrf_drawn[item.vrf] = 1'b1;
  return item;
endfunction

// Key source. A waiting key is held until it is taken, or with the withdraw
// knob dropped or replaced. A scripted key that is dropped or replaced goes
// back to the head of the script.
always @(posedge clk or negedge rst_n) begin : key_source
  if (!rst_n) begin
    key_valid <= 1'b0;
    key_scripted <= 1'b0;
  end else begin
    bit taken;
    bit offer;
    bit withdraw;
    taken = key_valid && key_ready;
    offer = source_on && (source_gap_percent == 0 || $urandom_range(99) >= source_gap_percent);
    withdraw = source_withdraw_percent != 0 && $urandom_range(99) < source_withdraw_percent;
    if (key_valid && !taken && source_on && withdraw) begin
      if (key_scripted) key_script.push_front(key);
      if ($urandom_range(1) == 0) begin
        key_valid <= 1'b0;
        source_withdrawn++;
      end else begin
        key <= draw_random_key();
        source_changed++;
      end
      key_scripted <= 1'b0;
    end else if (taken || !key_valid) begin
      if (offer) begin
        key_scripted <= key_script.size() != 0;
        key_valid <= 1'b1;
        key <= draw_key();
      end else key_valid <= 1'b0;
    end
  end
end

// Result sink. With a hold above 1 each ready or stall decision lasts a
// random 1 to sink_hold_cycles cycles, so the queue fills and drains in runs.
int unsigned sink_hold_cycles = 1;
int unsigned sink_hold_left = 0;

initial void'($value$plusargs("SINK_HOLD=%d", sink_hold_cycles));

always @(posedge clk or negedge rst_n) begin : result_sink
  if (!rst_n) begin
    result_ready <= 1'b0;
    sink_hold_left = 0;
  end else if (sink_ready_percent >= 100) begin
    result_ready <= 1'b1;
    sink_hold_left = 0;
  end else if (sink_hold_left > 1) sink_hold_left--;
  else begin
    result_ready <= $urandom_range(99) < sink_ready_percent;
    sink_hold_left = sink_hold_cycles > 1 ? $urandom_range(1, sink_hold_cycles) : 1;
  end
end

// Result timing. The result queue is a FIFO behind the fixed latency, so
// result_valid_o is high in exactly the cycles in which the oldest key not yet
// answered was accepted 32 or more cycles ago. A credit taken by a key comes
// back in the cycle after its result handshake.
longint unsigned timing_accepted[$];
longint unsigned timing_results = 0;
longint unsigned timing_waited = 0;
longint unsigned timing_full_cycles = 0;

always @(posedge clk or negedge rst_n) begin : result_timing
  if (!rst_n) timing_accepted.delete();
  else begin
    bit due;
    due = timing_accepted.size() != 0 && cycle >= timing_accepted[0] + Latency;
    if (result_valid && !due && timing_accepted.size() == 0)
      fail("result_valid_o high with no key outstanding");
    else if (result_valid && !due)
      fail(
          $sformatf(
          "result_valid_o high before the result of the key accepted %0d is due", timing_accepted[0]
          ));
    if (!result_valid && due)
      fail($sformatf(
           "result_valid_o low with the result of the key accepted %0d due since %0d",
           timing_accepted[0],
           timing_accepted[0] + Latency
           ));
    if (timing_accepted.size() >= ResultQueueDepth) timing_full_cycles++;
    if (key_valid && key_ready) begin
      if (timing_accepted.size() >= ResultQueueDepth)
        fail($sformatf("key accepted with %0d results outstanding", timing_accepted.size()));
      timing_accepted.push_back(cycle);
    end
    if (result_valid && result_ready && timing_accepted.size() != 0) begin
      if (cycle > timing_accepted[0] + Latency) timing_waited++;
      timing_results++;
      void'(timing_accepted.pop_front());
    end
  end
end

function automatic void stream_report();
  int unsigned vrf_count;
  vrf_count = 0;
  foreach (source_vrf_drawn[vrf]) vrf_count += source_vrf_drawn[vrf];
  note($sformatf(
       "key source: keys drawn for %0d VRFs, %0d waiting keys withdrawn and %0d replaced",
       vrf_count,
       source_withdrawn,
       source_changed
       ));
  if (source_withdraw_percent != 0)
    check(source_withdrawn != 0 && source_changed != 0,
          "withdraw knob set but no waiting key was withdrawn and replaced");
  note($sformatf(
       "result timing: %0d results at their exact cycle, %0d of them after waiting in the queue, %0d cycles with every credit taken",
       timing_results,
       timing_waited,
       timing_full_cycles
       ));
endfunction

// Change windows, declared by the host around each change
function automatic int unsigned window_open(bit exact);
  window_t window;
  window = '{default: 0};
  window.id = window_next++;
  window.opened = cycle;
  window.open = 1'b1;
  window.exact = exact && sink_ready_percent >= 100;
  windows[window.id] = window;
  window_current = window.id;
  return window.id;
endfunction

// Declare a window's writes as in-place rewrites of live buckets, each of which switches
// the addresses whose walks read its word
function automatic void window_writes(int unsigned id, write_op_t ops[$]);
  windows[id].grouped = 1'b1;
  windows[id].writes  = ops.size();
  foreach (ops[i]) window_write_of[id][cay_route_memory::op_slot(ops[i])] = i;
endfunction

// Write that switches a key of a grouped window: the last one of the change that writes a
// word of the key's walk before or after the change, or -1 when none does
function automatic int window_group(int unsigned id, cay_route_key_t item, answer_t old_answer,
                                    answer_t new_answer);
  int unsigned slots[$];
  string trace;
  string trace_new;
  answer_t walked_old;
  answer_t walked_new;
  int group;
  walked_old = host.memory.walk_slots(item.vrf, item.addr, 1'b1, trace, slots);
  walked_new = host.memory.walk_slots(item.vrf, item.addr, 1'b0, trace_new, slots);
  group = -1;
  foreach (slots[i])
  if (window_write_of[id].exists(slots[i]) && window_write_of[id][slots[i]] > group)
    group = window_write_of[id][slots[i]];

  // Check the host images against the reference, because the group rests on them
  if (walked_old != old_answer || walked_new != new_answer)
    fail($sformatf(
         "change %0d: host images give vrf %0d %032h %s before and %s after (%s), the reference %s and %s",
         id,
         item.vrf,
         item.addr,
         answer_text(
             walked_old
         ),
         answer_text(
             walked_new
         ),
         trace_new,
         answer_text(
             old_answer
         ),
         answer_text(
             new_answer
         )
         ));
  else if (group < 0 && old_answer != new_answer)
    fail($sformatf(
         "change %0d: vrf %0d %032h changes its answer but no write of the change reaches its walk",
         id,
         item.vrf,
         item.addr
         ));
  return group;
endfunction

// Close a window; with the sink always ready its link is the last slot cycle in it, and the
// slot cycles of a grouped window follow its writes one for one
function automatic void window_close(int unsigned id);
  longint unsigned seen_slots[$];
  windows[id].open = 1'b0;
  windows[id].closed = cycle;
  window_current = 0;
  if (windows[id].exact) begin
    foreach (slot_cycles[i])
    if (slot_cycles[i] >= windows[id].opened && slot_cycles[i] <= cycle) begin
      windows[id].link_cycle = slot_cycles[i];
      windows[id].link_known = 1'b1;
      seen_slots.push_back(slot_cycles[i]);
    end
    if (!windows[id].link_known) fail($sformatf("change %0d: no slot cycle seen", id));
    if (windows[id].grouped) begin
      if (seen_slots.size() != windows[id].writes)
        fail($sformatf(
             "change %0d: %0d slot cycles for %0d writes", id, seen_slots.size(), windows[id].writes
             ));
      else foreach (seen_slots[k]) window_write_cycle[id][k] = seen_slots[k];
    end
  end
  slot_cycles.delete();
  if (sb_deferred.exists(id)) begin
    foreach (sb_deferred[id][i]) judge_window(sb_deferred[id][i].expected, sb_deferred[id][i].seen);
    sb_deferred.delete(id);
  end
endfunction

function automatic string answer_text(answer_t answer);
  return $sformatf("%0s hop %0d /%0d", answer.status.name(), answer.next_hop, answer.length);
endfunction

// A key inside a window: old or new, one switch per address and one link per change
function automatic void judge_window(expect_t expected, answer_t seen);
  window_t window;
  bit is_old;
  bit is_new;
  logic [VrfWidth+AddrWidth-1:0] where;
  window = windows[expected.window];
  is_old = seen == expected.old_answer;
  is_new = seen == expected.new_answer;
  where  = {expected.key.vrf, expected.key.addr};
  sb_window_keys++;
  windows[expected.window].keys++;
  if (!is_old && !is_new) begin
    fail($sformatf(
         "change %0d: key vrf %0d %032h accepted %0d got %s, old %s, new %s",
         window.id,
         expected.key.vrf,
         expected.key.addr,
         expected.accepted,
         answer_text(
             seen
         ),
         answer_text(
             expected.old_answer
         ),
         answer_text(
             expected.new_answer
         )
         ));
    return;
  end
  if (is_old && is_new) return;
  if (window.grouped) begin
    judge_group(expected, is_new, seen);
    return;
  end
  if (window.link_known) begin
    if (is_old && expected.accepted > window.link_cycle || is_new && expected.accepted < window.link_cycle)
      fail($sformatf(
           "change %0d: key accepted %0d, link slot %0d, got the %0s answer %s",
           window.id,
           expected.accepted,
           window.link_cycle,
           is_old ? "old" : "new",
           answer_text(
               seen
           )
           ));
  end
  if (is_new) begin
    windows[expected.window].keys_new++;
    if (!window.new_seen || expected.accepted < window.new_first)
      windows[expected.window].new_first = expected.accepted;
    windows[expected.window].new_seen = 1'b1;
    window_switched[expected.window][where] = 1'b1;
  end else begin
    windows[expected.window].keys_old++;
    windows[expected.window].old_last = expected.accepted;
    if (window_switched.exists(expected.window) && window_switched[expected.window].exists(where))
      fail($sformatf(
           "change %0d: vrf %0d %032h switched back to the old answer (accepted %0d)",
           window.id,
           expected.key.vrf,
           expected.key.addr,
           expected.accepted
           ));
    else if (window.new_seen && expected.accepted > window.new_first)
      fail($sformatf(
           "change %0d: key accepted %0d got the old answer after a key accepted %0d got the new one",
           window.id,
           expected.accepted,
           window.new_first
           ));
  end
endfunction

// A key of a grouped window: its group switches once, at the slot of its own write
function automatic void judge_group(expect_t expected, bit is_new, answer_t seen);
  int unsigned id;
  int group;
  logic [VrfWidth+AddrWidth-1:0] where;
  id = expected.window;
  group = expected.group;
  where = {expected.key.vrf, expected.key.addr};
  if (is_new) begin
    windows[id].keys_new++;
    if (!windows[id].new_seen || expected.accepted < windows[id].new_first)
      windows[id].new_first = expected.accepted;
    windows[id].new_seen = 1'b1;
  end else begin
    windows[id].keys_old++;
    windows[id].old_last = expected.accepted;
  end

  // Keys that no write reaches failed at acceptance
  if (group < 0) return;
  if (window_write_cycle.exists(id) && window_write_cycle[id].exists(group)) begin
    longint unsigned slot;
    slot = window_write_cycle[id][group];
    if (!is_new && expected.accepted > slot || is_new && expected.accepted < slot)
      fail($sformatf(
           "change %0d: key vrf %0d %032h accepted %0d, slot of write %0d at %0d, got the %0s answer %s",
           id,
           expected.key.vrf,
           expected.key.addr,
           expected.accepted,
           group,
           slot,
           is_new ? "new" : "old",
           answer_text(
               seen
           )
           ));
  end
  if (is_new) begin
    if (!window_group_new[id].exists(group) || expected.accepted < window_group_new[id][group])
      window_group_new[id][group] = expected.accepted;
    window_switched[id][where] = 1'b1;
  end else if (window_switched.exists(id) && window_switched[id].exists(where))
    fail($sformatf(
         "change %0d: vrf %0d %032h switched back to the old answer (accepted %0d)",
         id,
         expected.key.vrf,
         expected.key.addr,
         expected.accepted
         ));
  else if (window_group_new.exists(
          id
      ) && window_group_new[id].exists(
          group
      ) && expected.accepted > window_group_new[id][group])
    fail($sformatf(
         "change %0d: key accepted %0d got the old answer after a key accepted %0d in the group of write %0d got the new one",
         id,
         expected.accepted,
         window_group_new[id][group],
         group
         ));
endfunction

// Compare one result with its key's expectation
function automatic void judge(expect_t expected, cay_route_result_t seen_result,
                              longint unsigned taken);
  answer_t seen;
  longint unsigned due;
  seen.status   = seen_result.status;
  seen.next_hop = seen_result.next_hop;
  seen.length   = seen_result.length;
  sb_results++;
  sb_status_count[seen_result.status]++;
  if (seen_result.tag != expected.key.tag)
    fail($sformatf(
         "result tag %0d, expected %0d (key vrf %0d %032h accepted %0d)",
         seen_result.tag,
         expected.key.tag,
         expected.key.vrf,
         expected.key.addr,
         expected.accepted
         ));

  // Latency
  due = expected.accepted + Latency;
  if (taken < due)
    fail($sformatf(
         "result of key accepted %0d taken at %0d, before %0d cycles",
         expected.accepted,
         taken,
         Latency
         ));
  else if (taken == due) sb_latency_checked++;
  else if ((!sb_any_handshake || sb_last_handshake < due) && ready_history.exists(
          due
      ) && ready_history[due]) begin
    sb_latency_checked++;
    fail($sformatf(
         "result of key accepted %0d taken at %0d, %0d cycles, with the queue empty and the sink ready",
         expected.accepted,
         taken,
         taken - expected.accepted
         ));
  end
  if (taken - expected.accepted > sb_latency_max) sb_latency_max = taken - expected.accepted;

  if (sb_accept_error && seen.status == StatusError) return;
  if (expected.window != 0) begin
    if (windows[expected.window].open) sb_deferred[expected.window].push_back('{expected, seen});
    else judge_window(expected, seen);
    return;
  end
  if (seen != expected.old_answer)
    fail($sformatf(
         "key vrf %0d %032h accepted %0d got %s, expected %s",
         expected.key.vrf,
         expected.key.addr,
         expected.accepted,
         answer_text(
             seen
         ),
         answer_text(
             expected.old_answer
         )
         ));
endfunction

// Monitor both streams at each clock edge
always @(posedge clk or negedge rst_n) begin : scoreboard
  if (!rst_n) begin
    sb_queue.delete();
    slot_cycles.delete();
    ready_history.delete();
    sb_any_handshake = 1'b0;
  end else begin
    ready_history[cycle] = result_ready;
    if (ready_history.exists(cycle - 200)) ready_history.delete(cycle - 200);
    if (!key_ready && key_ready_seen) begin
      ready_low_cycles++;
      if (window_current != 0) slot_cycles.push_back(cycle);
    end
    if (key_valid && key_ready) begin
      expect_t expected;
      expected.key = key;
      expected.accepted = cycle;
      expected.old_answer = ref_model.lookup(key.vrf, key.addr);
      expected.window = window_current;
      expected.new_answer = window_current != 0 ? ref_model.lookup_new(key.vrf, key.addr) :
          expected.old_answer;
      expected.group = window_current != 0 && windows[window_current].grouped ?
          window_group(window_current, key, expected.old_answer, expected.new_answer) : -1;
      sb_queue.push_back(expected);
      sb_keys++;
      keys_accepted++;
    end
    if (result_valid && result_ready) begin
      results_taken++;
      if (sb_queue.size() == 0)
        fail($sformatf("result tag %0d with no key outstanding", result.tag));
      else judge(sb_queue.pop_front(), result, cycle);
      sb_last_handshake = cycle;
      sb_any_handshake  = 1'b1;
    end
  end
end

// Result held while it waits
bit result_held = 1'b0;
cay_route_result_t result_last;

always @(posedge clk or negedge rst_n) begin : stream_rules
  if (!rst_n) begin
    result_held <= 1'b0;
    key_ready_seen <= 1'b0;
  end else begin
    if (key_ready) key_ready_seen <= 1'b1;
    if (result_held && !result_valid) fail("result_valid_o fell without a handshake");
    if (result_held && result_valid && result != result_last)
      fail("result_o changed while it waited");
    result_held <= result_valid && !result_ready;
    result_last <= result;
  end
end

// Stop the source and wait for every result
task automatic drain(int unsigned max_cycles = 20000);
  int unsigned waited;
  source_on = 1'b0;
  @(posedge clk);
  while (key_valid) @(posedge clk);
  waited = 0;
  while (sb_queue.size() != 0 && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  check(sb_queue.size() == 0, $sformatf(
        "%0d results missing after %0d cycles", sb_queue.size(), waited));
  wait_cycles(40);
  check(!result_valid, "result valid with no key outstanding");
endtask

function automatic void sb_report();
  stream_report();
  note($sformatf(
       "scoreboard: %0d keys, %0d results (HIT %0d, NO_ROUTE %0d, NO_VRF %0d, ERROR %0d), %0d in change windows",
       sb_keys,
       sb_results,
       sb_status_count[0],
       sb_status_count[1],
       sb_status_count[2],
       sb_status_count[3],
       sb_window_keys
       ));
  note($sformatf(
       "latency: %0d keys checked at exactly %0d cycles, longest %0d",
       sb_latency_checked,
       Latency,
       sb_latency_max
       ));
  note($sformatf(
       "host: %0d changes, %0d rejected, %0d bucket writes (max %0d per change), %0d DATA writes, %0d skipped as staged, %0d slot commands",
       host.changes_planned,
       host.changes_rejected,
       host.bucket_writes,
       host.bucket_writes_max,
       data_writes,
       data_writes_skipped,
       slot_commands
       ));
  if (host.changes_in_place != 0)
    note($sformatf(
         "host: %0d changes planned in place, %0d of them over several buckets",
         host.changes_in_place,
         host.changes_in_place_multi
         ));
endfunction
