// Host sequences over the command path

function automatic void models_reset();
  host = new();
  ref_model = new();
  source_pool.delete();
endfunction

// Send one planned write
task automatic send_op(write_op_t op);
  if (op.kind == OpVrf) cmd_write_vrf(op.vrf, op.valid, op.level, op.index);
  else write_bucket(op.level, op.index, op.image);
endtask

// Plan a change, send it inside a declared window and commit it to the reference
task automatic apply_change(input cay_route_change change, output bit ok, input bit exact = 1'b0);
  write_op_t ops[$];
  int unsigned freed[$];
  int unsigned window;
  ref_model.begin_change(change);
  ok = host.plan_change(change, ops, freed);
  if (!ok) begin
    ref_model.abort();
    return;
  end
  if (ops.size() == 0) begin
    ref_model.commit();
    return;
  end
  window = window_open(exact);
  if (host.last_in_place && ops.size() > 1) window_writes(window, ops);
  foreach (ops[i]) send_op(ops[i]);
  engine_wait_idle();
  window_close(window);
  ref_model.commit();
  source_refresh();
endtask

task automatic route_announce(input int unsigned vrf, input addr_t prefix,
                              input int unsigned length, input hop_t next_hop, output bit ok);
  cay_route_change change;
  change = new();
  change.vrf = vrf;
  change.announce(prefix, length, next_hop);
  apply_change(change, ok);
endtask

task automatic route_withdraw(input int unsigned vrf, input addr_t prefix,
                              input int unsigned length, output bit ok);
  cay_route_change change;
  change = new();
  change.vrf = vrf;
  change.withdraw(prefix, length);
  apply_change(change, ok);
endtask

// Create or replace a whole VRF
task automatic vrf_load(input int unsigned vrf, input cay_route_table table_in, output bit ok,
                        input bit exact = 1'b0);
  cay_route_change change;
  change = new();
  change.vrf = vrf;
  change.whole = 1'b1;
  change.valid = 1'b1;
  change.table_new = table_in;
  apply_change(change, ok, exact);
  if (!ok)
    fail($sformatf("vrf %0d with %0d routes rejected: %s", vrf, table_in.size(), host.reason));
endtask

task automatic vrf_remove(int unsigned vrf);
  cay_route_change change;
  bit ok;
  change = new();
  change.vrf = vrf;
  change.whole = 1'b1;
  change.valid = 1'b0;
  apply_change(change, ok);
endtask

function automatic void report_tree(int unsigned vrf);
  if (!host.trees.exists(vrf)) return;
  note($sformatf(
       "vrf %0d: %0d routes, start level %0d, buckets per level %0d/%0d/%0d/%0d",
       vrf,
       host.routes[vrf].size(),
       host.trees[vrf].start_level,
       host.trees[vrf].per_level[1],
       host.trees[vrf].per_level[2],
       host.trees[vrf].per_level[3],
       host.trees[vrf].per_level[4]
       ));
endfunction
