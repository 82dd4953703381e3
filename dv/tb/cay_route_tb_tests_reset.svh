`ifdef CAY_ROUTE_TB_DISPATCH
"reset_random": test_reset_random();
"reset_mid_command": test_reset_mid_command();
`else
// Reset tests

// Check the outputs while reset is asserted
always @(negedge clk) begin : reset_outputs
  if (!rst_n)
    check(!key_ready && !result_valid && !awready && !wready && !arready && !bvalid && !rvalid,
          $sformatf(
          "in reset: key_ready %0b result_valid %0b awready %0b wready %0b arready %0b bvalid %0b rvalid %0b",
          key_ready,
          result_valid,
          awready,
          wready,
          arready,
          bvalid,
          rvalid
          ));
end

// Check the outputs just after reset is asserted, before any clock edge
always @(negedge rst_n) begin : reset_assert
  #0.1;
  if (!rst_n)
    check(!key_ready && !result_valid && !awready && !wready && !arready && !bvalid && !rvalid,
          "outputs not low at once when reset is asserted");
end

// Watch the readies and the offered keys from each reset release
bit rs_release_pending = 1'b0;
longint unsigned rs_ready_delay = 0;
longint unsigned rs_offered_in_init = 0;

always @(posedge rst_n) begin
  rs_release_pending = 1'b1;
  rs_offered_in_init = 0;
end

always @(posedge clk) begin : reset_release
  if (rst_n && rs_release_pending) begin
    if (key_valid && !key_ready) rs_offered_in_init++;
    if (key_ready || awready || wready || arready) begin
      rs_ready_delay = cycle - reset_release_cycle;
      rs_release_pending = 1'b0;
      check(key_ready && awready && wready && arready, $sformatf(
            "readies rise apart after reset: key %0b aw %0b w %0b ar %0b",
            key_ready,
            awready,
            wready,
            arready
            ));
      check(rs_ready_delay >= VrfCount, $sformatf(
            "readies rise %0d cycles after reset, before the VRF table can be cleared",
            rs_ready_delay
            ));
    end
  end
end

// Offer keys from the first release on in the random-state test
initial begin
  #2;
  if (test_name == "reset_random") begin
    source_vrfs = '{0, 1, 2, 3, 4, 511, 1023};
    if (source_withdraw_percent == 0) source_withdraw_percent = 30;
    if (source_spread_percent == 0) source_spread_percent = 50;
    sink_ready_percent = 60;
    source_on = 1'b1;
  end
end

// Fast AXI handshakes for long register sweeps
task automatic rs_axi_fast(input bit fast);
  axi_valid_gap_percent = fast ? 0 : 20;
  axi_bready_percent = fast ? 100 : 80;
  axi_rready_percent = fast ? 100 : 80;
endtask

// Compare every register with its reset value
task automatic rs_expect_reset_values(input string what);
  int unsigned ids[$];
  int unsigned nonzero;
  dt_expect(RegId, IdValue, what);
  dt_expect(RegVersion, VersionValue, what);
  dt_expect(RegEngine, 32'(1) << EngineInitDoneBit, what);
  dt_expect(RegStatus, 0, what);
  dt_expect(RegIrqEnable, 0, what);
  dt_expect(RegFifoFree, CmdFifoDepth, what);
  dt_expect(RegCmd, 0, what);
  dt_expect(RegParityCount, 0, what);
  dt_expect(RegParityWhere, 0, what);
  check(!irq, $sformatf("%s: irq_o high", what));

  // Read every DATA register
  for (int unsigned k = 0; k < StagingWords; k++)
    ids.push_back(axi_read_post(RegDataBase + AxiAddrWidth'(4 * k)));
  while (axi_read_answered <= ids[$]) @(posedge clk);
  nonzero = 0;
  foreach (ids[k]) begin
    if (axi_read_data[ids[k]] != 0 || axi_read_resp[ids[k]] != RespOkay) nonzero++;
    axi_read_data.delete(ids[k]);
    axi_read_resp.delete(ids[k]);
  end
  check(nonzero == 0, $sformatf("%s: %0d DATA reads not OKAY and zero", what, nonzero));
endtask

// Send a key to every VRF and read every VRF entry
task automatic rs_expect_vrf_table_clear(input string what);
  longint unsigned results_before;
  longint unsigned no_vrf_before;
  int unsigned wrong;
  results_before = sb_results;
  no_vrf_before  = sb_status_count[StatusNoVrf];
  for (int unsigned vrf = 0; vrf < VrfCount; vrf++)
    send_key(vrf, {$urandom, $urandom, $urandom, $urandom});
  while (key_script.size() != 0) @(posedge clk);
  wrong = 0;
  for (int unsigned vrf = 0; vrf < VrfCount; vrf++) begin
    logic [VrfEntryBits-1:0] entry;
    read_vrf(vrf, entry);
    if (entry != '0) begin
      wrong++;
      if (wrong <= 4) fail($sformatf("%s: VRF entry %0d reads 0x%05h", what, vrf, entry));
    end
  end
  check(wrong == 0, $sformatf("%s: %0d VRF entries not clear", what, wrong));
  wait_cycles(2 * Latency);
  note($sformatf(
       "%s: %0d of %0d results NO_VRF after keys to all %0d VRFs, %0d VRF entries not 0",
       what,
       sb_status_count[StatusNoVrf] - no_vrf_before,
       sb_results - results_before,
       VrfCount,
       wrong
       ));
  check(sb_results - results_before >= VrfCount, $sformatf(
        "%s: only %0d results for the keys to every VRF", what, sb_results - results_before));
  check(sb_status_count[StatusNoVrf] - no_vrf_before == sb_results - results_before, $sformatf(
        "%s: results other than NO_VRF before any VRF write", what));
endtask

// A free bucket that the host takes last
function automatic int unsigned rs_spare_bucket(input int unsigned level,
                                                input int unsigned back);
  return host.free_list[level][host.free_list[level].size()-1-back];
endfunction

// Count the set bits of a bucket word
function automatic int unsigned rs_ones(input image_t image);
  int unsigned count;
  count = 0;
  foreach (image[i]) count += image[i];
  return count;
endfunction

// Reset, wait for init done and start the models again
task automatic rs_reset(output longint unsigned keys_base);
  apply_reset();
  keys_base = sb_keys;
  sb_accept_error = 1'b0;
  models_reset();
  key_script.delete();
  wait_init();
  note($sformatf(
       "readies rose %0d cycles after the release, %0d cycles of keys offered before",
       rs_ready_delay,
       rs_offered_in_init
       ));
endtask

// Stop the keys and compare the counters with the keys since reset
task automatic rs_expect_counts(input longint unsigned keys_base, input string what);
  drain();
  dt_expect(RegLookups, 32'(sb_keys - keys_base), what);
  dt_expect(RegParityCount, 0, what);
endtask

// Route-level and level-3 image with entry 0 and part of entry 1 in words 0 to 2
function automatic image_t rs_short_image();
  image_t image;
  cay_route_entry_t entry;
  image = '0;
  entry.length = 8'd40;
  entry.suffix = {$urandom, $urandom};
  entry.payload = PayloadWidth'($urandom_range(RouteBuckets - 1));
  image[0+:EntryBits] = entry;
  image[EntryBits+:8] = 8'($urandom);
  return image;
endfunction

// Normal traffic on a loaded table after the reset checks
task automatic rs_traffic(input bit with_level1, input longint unsigned keys_base,
                          input string what);
  int unsigned vrfs[$];
  vrfs = '{1, 2, 3, 4, 77, 1023};
  traffic_start(vrfs, 10, 70);
  load_level_shapes(with_level1);
  for (int unsigned vrf = 1; vrf <= 4; vrf++) send_edges(vrf, 20);
  wait_cycles(3000);
  rs_expect_counts(keys_base, what);
  dt_expect(RegStatus, 0, what);
endtask

// Reset from random initial state
task automatic test_reset_random();
  longint unsigned keys_base;
  note($sformatf(
       "first reset from random initial state: readies rose %0d cycles after the release, keys offered in %0d cycles before",
       rs_ready_delay,
       rs_offered_in_init
       ));
  check(rs_offered_in_init > VrfCount / 2, "few keys offered while the VRF table was cleared");
  keys_base = 0;

  // Check the registers, the VRF table and the first keys
  rs_axi_fast(1'b1);
  rs_expect_reset_values("after the first reset");
  rs_expect_vrf_table_clear("after the first reset");

  // Read an unwritten bucket at each level. The flop model stores each word
  // XOR an address pattern, so the bits cannot tell a random start from a zero
  // one. They are logged to compare seeds, and the READs must set no STATUS bit.
  for (int unsigned level = 1; level <= LevelRoute; level++) begin
    image_t image;
    int unsigned index;
    index = rs_spare_bucket(level, 0);
    read_bucket(level, index, image);
    note($sformatf(
         "unwritten level %0d bucket %0d holds %0d set bits of %0d",
         level,
         index,
         rs_ones(
             image
         ),
         level_word_bits(
             level
         )
         ));
  end
  dt_expect(RegStatus, 0, "STATUS after READs of unwritten buckets");
  rs_expect_counts(keys_base, "after the first keys");
  check(sb_status_count[StatusNoVrf] == sb_results, $sformatf(
        "%0d of %0d results NO_VRF before any VRF write", sb_status_count[StatusNoVrf], sb_results
        ));

  // Load tables and run normal traffic
  rs_axi_fast(1'b0);
  rs_traffic(1'b1, keys_base, "after the traffic");
endtask

// Set every register that reset clears to a value other than its reset value
task automatic rs_dirty_registers(input int unsigned vrf);
  logic [VrfEntryBits-1:0] entry;
  logic [31:0] value;
  int unsigned position;
  dt_write(RegIrqEnable, 32'h3f);
  position = $urandom_range(0, VrfEntryBits - 1);

  // Accept ERROR until the reset, because keys of the flipped entry can wait
  // in the result queue long after the bit is restored
  sb_accept_error = 1'b1;
  dt_flip(DtVrfTable, vrf, position);
  dt_parity_keys(vrf, 4);
  dt_flip(DtVrfTable, vrf, position);
  read_vrf(vrf, entry);
  dt_read(RegStatus, value);
  check(value[StatusParityBit], $sformatf("STATUS 0x%08h without the parity bit", value));
  dt_read(RegParityCount, value);
  check(value != 0, "PARITY_COUNT zero after a parity error");
  dt_read(RegParityWhere, value);
  check(value == dt_where(TableVrf, vrf), $sformatf("PARITY_WHERE 0x%08h", value));
  dt_read(RegEngine, value);
  check(value[EngineReadbackValidBit], "read-back valid clear after a READ_VRF");
  dt_read(RegLookups, value);
  check(value != 0, "LOOKUPS zero after keys");
  wait_cycles(2);
  check(irq, "irq_o low with the parity bit set and enabled");
endtask

// Reset among DATA words, then stage a few words and write them to two levels
task automatic rs_round_data(input int unsigned round);
  longint unsigned keys_base;
  int unsigned cut;
  image_t staged;
  image_t want;
  image_t seen;
  int unsigned vrfs[$];
  models_reset();
  vrfs = '{1, 2, 3};
  traffic_start(vrfs, 10, 70);
  load_level_shapes(1'b0);
  rs_dirty_registers(2);

  // Reset part way through an upper-level image
  cut = $urandom_range(8, StagingWords - 8);
  note($sformatf("round %0d: reset after %0d of %0d DATA words", round, cut, StagingWords));
  for (int unsigned k = 0; k < cut; k++) cmd_data(k, $urandom);
  wait_cycles($urandom_range(0, 6));
  rs_reset(keys_base);
  rs_expect_reset_values($sformatf("round %0d after reset among DATA words", round));
  for (int unsigned vrf = 1; vrf <= 3; vrf++) send_key(vrf, '0);

  // Write only words 0 to 2 and expect zero in every other word
  staged = rs_short_image();
  for (int unsigned k = 0; k < 3; k++) cmd_data(k, staged[RegWidth*k+:RegWidth]);
  for (int unsigned level = 3; level <= LevelRoute; level++) begin
    int unsigned index;
    index = rs_spare_bucket(level, round);
    cmd_write_bucket(level, index);
    dt_expect_status(0, $sformatf("round %0d: WRITE_BUCKET level %0d after reset", round, level));
    want = with_parity(staged, level);
    read_bucket(level, index, seen);
    if (seen != want)
      fail($sformatf(
           "round %0d: level %0d bucket %0d after reset staging%s",
           round,
           level,
           index,
           image_diff(
               seen, want
           )
           ));
  end
  rs_expect_counts(keys_base, $sformatf("round %0d after reset among DATA words", round));
endtask

// Reset with the engine halted by a command error and commands behind it
task automatic rs_round_halt();
  longint unsigned keys_base;
  int unsigned vrfs[$];
  logic [31:0] value;
  image_t image;
  image_t seen;
  int unsigned index;
  note("reset with the engine halted by an invalid opcode");
  vrfs = '{1, 2, 3, 600};
  traffic_start(vrfs, 10, 70);
  cmd_word(32'h0);
  for (int unsigned k = 0; k < 20; k++) cmd_read_vrf(k);
  axi_wait_writes();
  engine_wait_idle();
  dt_read(RegStatus, value);
  check(value[StatusInvalidCommandBit] && value[StatusDiscardedBit], $sformatf(
        "STATUS 0x%08h after an invalid opcode and the commands behind it", value));
  rs_reset(keys_base);
  rs_expect_reset_values("after reset of the halted engine");

  // Check that the engine runs again
  image = any_level_image();
  index = rs_spare_bucket(2, 0);
  write_bucket(2, index, image);
  dt_expect_status(0, "WRITE_BUCKET after reset of the halted engine");
  read_bucket(2, index, seen);
  check(seen == with_parity(image, 2), "bucket written after reset of the halted engine differs");
  rs_expect_counts(keys_base, "after reset of the halted engine");
endtask

// Reset with slot commands queued behind one another
task automatic rs_round_backlog();
  longint unsigned keys_base;
  int unsigned vrfs[$];
  logic [31:0] value;
  int unsigned free_before;
  note("reset with READ commands queued in the FIFO");
  vrfs = '{1, 2, 3, 600};
  traffic_start(vrfs, 10, 70);
  rs_axi_fast(1'b1);
  for (int unsigned k = 0; k < 24; k++) begin
    cmd_read_bucket(1 + k % LevelRoute, rs_spare_bucket(1 + k % LevelRoute, 0));
    cmd_data(k, $urandom);
  end
  wait_cycles(8);
  dt_read(RegFifoFree, value);
  free_before = value;
  dt_read(RegEngine, value);
  note($sformatf("FIFO_FREE %0d and ENGINE 0x%08h before the reset", free_before, value));
  check(free_before < CmdFifoDepth && value[EngineBusyBit], "no backlog before the reset");
  rs_reset(keys_base);
  rs_expect_reset_values("after reset with a backlog");

  // Check that no READ of the lost backlog completes after the reset
  wait_cycles(300);
  dt_expect(RegEngine, 32'(1) << EngineInitDoneBit,
            "ENGINE 300 cycles after reset with a backlog");
  rs_axi_fast(1'b0);
  rs_expect_counts(keys_base, "after reset with a backlog");
endtask

// Reset again while the VRF table is being cleared
task automatic rs_round_init();
  longint unsigned keys_base;
  int unsigned vrfs[$];
  int unsigned hold;
  vrfs = '{1, 2, 3, 600};
  models_reset();
  traffic_start(vrfs, 10, 70);
  load_level_shapes(1'b0);
  hold = $urandom_range(50, VrfCount - 50);
  note($sformatf("reset again %0d cycles into the VRF clear", hold));
  apply_reset();
  repeat (hold) @(posedge clk);
  check(!key_ready && !awready && !wready && !arready, "readies high during the VRF clear");
  rs_reset(keys_base);
  rs_axi_fast(1'b1);
  rs_expect_reset_values("after a reset during the VRF clear");
  rs_expect_vrf_table_clear("after a reset during the VRF clear");
  rs_axi_fast(1'b0);
  rs_expect_counts(keys_base, "after a reset during the VRF clear");
endtask

// Reset at an offset from the slot of one command, then read the bucket it wrote
task automatic rs_round_slot(input int unsigned round, input int offset, input bit read_only,
                             ref int unsigned old_count, ref int unsigned new_count);
  longint unsigned keys_base;
  longint unsigned slot_cycle;
  int unsigned level;
  int unsigned index;
  int unsigned id;
  int unsigned waited;
  image_t old_word;
  image_t new_word;
  image_t image;
  image_t seen;
  bit is_old;
  bit is_new;
  level = 1 + round % LevelRoute;
  index = rs_spare_bucket(level, round / LevelRoute);
  read_bucket(level, index, old_word);
  do begin
    image = any_level_image();
    new_word = with_parity(image, level);
  end while (new_word == old_word);
  if (!read_only) stage_image(level, image);
  engine_wait_idle();

  // Find the slot cycle, or at offset -1 reset in the cycle in which the CMD
  // write is accepted, before it can execute
  id = axi_write_issued;
  if (read_only) cmd_read_bucket(level, index);
  else cmd_write_bucket(level, index);
  waited = 0;
  slot_cycle = 0;
  if (offset < 0) begin
    bit aw_seen = 1'b0;
    bit w_seen = 1'b0;
    while (!(aw_seen && w_seen) && waited < 200) begin
      @(posedge clk);
      if (awvalid && awready && awaddr == RegCmd) aw_seen = 1'b1;
      if (wvalid && wready) w_seen = 1'b1;
      waited++;
    end
  end else begin
    forever begin
      @(posedge clk);
      waited++;
      if (!key_ready) begin
        slot_cycle = cycle;
        break;
      end
      if (waited > 500) break;
    end
    check(slot_cycle != 0, $sformatf("round %0d: no slot cycle seen", round));
    repeat (offset) @(posedge clk);
  end
  rs_reset(keys_base);

  // Old or new word, new once the marker has passed every table
  if (read_only) begin
    note($sformatf(
         "round %0d: reset %0d cycles after the slot of a level %0d read", round, offset, level));
    dt_expect(RegEngine, 32'(1) << EngineInitDoneBit, $sformatf(
              "round %0d: ENGINE after reset with a READ at slot offset %0d", round, offset));
    wait_cycles(200);
    dt_expect(
        RegEngine, 32'(1) << EngineInitDoneBit, $sformatf(
        "round %0d: ENGINE 200 cycles after reset with a READ at slot offset %0d", round, offset
        ));
    return;
  end
  read_bucket(level, index, seen);
  is_old = seen == old_word;
  is_new = seen == new_word;
  old_count += is_old;
  new_count += is_new;
  note($sformatf(
       "round %0d: reset %0d cycles after the slot of a level %0d write, %0s word",
       round,
       offset,
       level,
       is_new ? "new" : is_old ? "old" : "mixed"
       ));
  if (!is_old && !is_new)
    fail($sformatf(
         "round %0d: level %0d bucket %0d is neither the old nor the new word%s",
         round,
         level,
         index,
         image_diff(
             seen, new_word
         )
         ));
  else if (offset < 0 && !is_old)
    fail($sformatf("round %0d: a WRITE_BUCKET lost to reset before execution took effect", round
         ));
  else if (offset >= int'(Latency) && !is_new)
    fail($sformatf(
         "round %0d: a WRITE_BUCKET whose marker had passed its table was undone by reset", round
         ));
endtask

// Reset in the middle of DATA staging, of a halted engine, of a backlog and of slots
task automatic test_reset_mid_command();
  longint unsigned keys_base;
  int unsigned vrfs[$];
  int unsigned old_count;
  int unsigned new_count;
  int unsigned round;
  if (source_withdraw_percent == 0) source_withdraw_percent = 30;
  if (source_spread_percent == 0) source_spread_percent = 20;
  for (int unsigned round = 0; round < 3; round++) rs_round_data(round);
  rs_round_halt();
  rs_round_backlog();
  rs_round_init();

  // Sweep the reset across the slot of a write, with full-rate keys and the sink ready
  vrfs = '{1, 2, 3, 600};
  traffic_start(vrfs, 0, 100);
  old_count = 0;
  new_count = 0;
  round = 0;
  for (int offset = -1; offset <= 40; offset += offset < 4 ? 1 : offset < 28 ? 2 : 4) begin
    rs_round_slot(round, offset, 1'b0, old_count, new_count);
    round++;
  end
  for (int i = 0; i < 4; i++) rs_round_slot(i, 4 + 6 * i, 1'b1, old_count, new_count);
  note($sformatf("slot sweep: %0d old and %0d new words after reset", old_count, new_count));
  check(old_count != 0 && new_count != 0, "the slot sweep did not straddle the write");

  // Load tables and run normal traffic
  rs_reset(keys_base);
  rs_traffic(1'b1, keys_base, "after the reset rounds");
endtask
`endif
