// Result sink stall tests
`ifndef CAY_ROUTE_TB_DISPATCH

localparam int unsigned StallVrf = 7;

// Cycles after the first result handshake before key_ready_o is judged
localparam int unsigned StallResumeSlack = 4;

typedef struct {
  logic [TagWidth-1:0] tag;
  longint unsigned accepted;
  longint unsigned taken;
} stall_key_t;

bit stall_watch = 1'b0;
stall_key_t stall_pending[$];
stall_key_t stall_done[$];

// Record every key and result while the test watches
always @(posedge clk) begin : stall_monitor
  if (rst_n && stall_watch) begin
    if (key_valid && key_ready) stall_pending.push_back('{key.tag, cycle, 0});
    if (result_valid && result_ready) begin
      stall_key_t item;
      if (stall_pending.size() == 0) fail("stall monitor: result with no key outstanding");
      else begin
        item = stall_pending.pop_front();
        item.taken = cycle;
        stall_done.push_back(item);
      end
    end
  end
end

// Stall the sink for a number of cycles while keys are offered in every cycle
task automatic stall_round(input int unsigned length, input bit with_read);
  stall_key_t stalled[$];
  int unsigned accepted;
  int unsigned ready_when_full;
  int unsigned offer_gaps;
  int unsigned handshakes;
  bit valid_seen;
  longint unsigned first_valid;
  longint unsigned stall_end;
  longint unsigned read_cycle;
  bit read_done;
  logic [VrfEntryBits-1:0] entry;
  logic [VrfEntryBits-1:0] want;
  longint unsigned first_handshake;
  longint unsigned first_resume;
  bit handshake_seen;
  bit resumed;
  int unsigned taken_after;
  int unsigned accepted_after;
  int unsigned ready_low_after;
  int unsigned base;
  int unsigned exact;

  note($sformatf("stall of %0d cycles%0s", length, with_read ? " with a READ_VRF" : ""));

  // Stop the sink with the queue empty
  drain();
  sink_ready_percent = 0;
  wait_cycles(2);
  check(!result_ready, "result_ready_i still high after the sink stopped");
  check(stall_pending.size() == 0, $sformatf(
        "%0d keys outstanding before the stall", stall_pending.size()));

  // Start the source between edges so that the loop below sees its first key
  source_gap_percent = 0;
  @(negedge clk);
  source_on = 1'b1;

  // Offer keys against the stalled sink
  accepted = 0;
  ready_when_full = 0;
  offer_gaps = 0;
  handshakes = 0;
  valid_seen = 1'b0;
  first_valid = 0;
  read_done = 1'b0;
  read_cycle = 0;
  stall_end = 0;
  fork
    begin
      for (int unsigned n = 0; n < length; n++) begin
        @(posedge clk);
        if (n != 0 && !key_valid) offer_gaps++;
        if (key_ready && accepted >= ResultQueueDepth) ready_when_full++;
        if (key_valid && key_ready) accepted++;
        if (result_valid && !valid_seen) begin
          valid_seen  = 1'b1;
          first_valid = cycle;
        end
        if (result_valid && result_ready) handshakes++;
      end
      stall_end = cycle;
    end
    begin
      if (with_read) begin
        wait_cycles(length / 4);
        note("READ_VRF issued with the sink stalled");
        read_vrf(StallVrf, entry);
        read_cycle = cycle;
        read_done  = 1'b1;
      end
    end
  join
  stalled = stall_pending;

  // Check the stalled interval
  note($sformatf(
       "stalled %0d cycles: %0d keys accepted, key_ready_o high %0d times after the queue filled, %0d results waiting",
       length,
       accepted,
       ready_when_full,
       stalled.size()
       ));
  check(offer_gaps == 0, $sformatf("no key offered in %0d stalled cycles", offer_gaps));
  check(handshakes == 0, $sformatf("%0d result handshakes with the sink stalled", handshakes));
  check(accepted == ResultQueueDepth, $sformatf(
        "%0d keys accepted with the sink stalled, expected %0d", accepted, ResultQueueDepth));
  check(ready_when_full == 0, $sformatf(
        "key_ready_o high in %0d cycles with every credit taken", ready_when_full));
  check(stalled.size() == accepted, $sformatf(
        "%0d results outstanding for %0d keys", stalled.size(), accepted));
  if (stalled.size() != 0) begin
    check(valid_seen && first_valid == stalled[0].accepted + Latency, $sformatf(
          "first stalled key accepted %0d, result_valid_o first high at %0d",
          stalled[0].accepted,
          first_valid
          ));
  end
  if (with_read) begin
    want = host.memory.vrf.exists(StallVrf) ? host.memory.vrf[StallVrf] : '0;
    note(
        $sformatf(
        "READ_VRF %0d gave 0x%05h at %0d, stall ends at %0d", StallVrf, entry, read_cycle, stall_end
        ));
    check(read_done && read_cycle < stall_end, "READ_VRF did not complete with the sink stalled");
    check(entry == want, $sformatf("READ_VRF %0d gave 0x%05h, written 0x%05h", StallVrf, entry, want
          ));
  end

  // Release the sink with the source still on
  base = stall_done.size();
  @(negedge clk);
  sink_ready_percent = 100;
  handshake_seen = 1'b0;
  resumed = 1'b0;
  first_handshake = 0;
  first_resume = 0;
  taken_after = 0;
  accepted_after = 0;
  ready_low_after = 0;
  for (int unsigned n = 0; n < 5 * ResultQueueDepth; n++) begin
    @(posedge clk);
    if (handshake_seen && cycle > first_handshake + StallResumeSlack && !key_ready)
      ready_low_after++;
    if (result_valid && result_ready) begin
      if (!handshake_seen) first_handshake = cycle;
      handshake_seen = 1'b1;
      taken_after++;
    end
    if (key_valid && key_ready) begin
      if (!resumed) first_resume = cycle;
      resumed = 1'b1;
      accepted_after++;
    end
  end

  // Check the release
  note($sformatf(
       "released: first result taken at %0d, first key accepted %0d cycles later, %0d results and %0d keys in %0d cycles, key_ready_o low %0d times",
       first_handshake,
       first_resume - first_handshake,
       taken_after,
       accepted_after,
       5 * ResultQueueDepth,
       ready_low_after
       ));
  check(resumed && first_resume > first_handshake,
        "key acceptance did not resume after the release");
  check(ready_low_after == 0, $sformatf(
        "key_ready_o low in %0d cycles after the sink returned", ready_low_after));
  check(
      stall_done.size() >= base + stalled.size(), $sformatf(
      "%0d of %0d stalled results left after the release", stall_done.size() - base, stalled.size()
      ));
  foreach (stalled[i]) begin
    if (base + i >= stall_done.size()) break;
    check(stall_done[base+i].tag == stalled[i].tag, $sformatf(
          "result %0d after the release has tag %0d, stalled key %0d had tag %0d",
          i,
          stall_done[base+i].tag,
          i,
          stalled[i].tag
          ));
  end
  if (stall_done.size() >= base + stalled.size() && stalled.size() != 0)
    note($sformatf(
         "the %0d stalled results left in %0d cycles",
         stalled.size(),
         stall_done[base+stalled.size()-1].taken - stall_done[base].taken + 1
         ));

  // Let the queue drain, then time fresh keys
  drain();
  check(stall_pending.size() == 0, $sformatf(
        "%0d results lost after the drain", stall_pending.size()));
  base = stall_done.size();
  source_on = 1'b1;
  wait_cycles(2 * Latency);
  drain();
  exact = 0;
  for (int unsigned i = base; i < stall_done.size(); i++) begin
    if (stall_done[i].taken - stall_done[i].accepted == Latency) exact++;
    else
      fail($sformatf(
           "key accepted %0d after the drain taken at %0d, %0d cycles",
           stall_done[i].accepted,
           stall_done[i].taken,
           stall_done[i].taken - stall_done[i].accepted
           ));
  end
  note($sformatf(
       "after the drain %0d of %0d keys came out in exactly %0d cycles",
       exact,
       stall_done.size() - base,
       Latency
       ));
  check(stall_done.size() > base, "no key sent after the drain");
endtask

task automatic test_sink_stall();
  cay_route_table routes;
  bit ok;
  logic [31:0] value;
  logic [1:0] resp;

  // Load a small route set
  routes = make_table(40, 2, 64, 500);
  vrf_load(StallVrf, routes, ok);
  report_tree(StallVrf);
  source_vrfs = '{StallVrf};
  source_refresh();
  sink_ready_percent = 100;
  stall_watch = 1'b1;

  // Stall three times
  stall_round(300, 1'b0);
  stall_round(777, 1'b1);
  stall_round(413, 1'b0);

  // Compare the lookup count with the keys sent
  axi_read(RegLookups, value, resp);
  note($sformatf("LOOKUPS reads %0d, %0d keys accepted", value, keys_accepted));
  check(resp == RespOkay && value == 32'(keys_accepted), $sformatf(
        "LOOKUPS reads %0d after %0d keys", value, keys_accepted));
  check(stall_done.size() == keys_accepted, $sformatf(
        "%0d results for %0d keys", stall_done.size(), keys_accepted));
  stall_watch = 1'b0;
endtask
`else
"sink_stall": test_sink_stall();
`endif
