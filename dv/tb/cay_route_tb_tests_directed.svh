`ifdef CAY_ROUTE_TB_DISPATCH
"parity_errors": test_parity_errors();
"parity_clear_race": test_parity_clear_race();
"cmd_errors": test_cmd_errors();
"form_errors": test_form_errors();
"overflow_mid_data": test_overflow_mid_data();
"slot_back_to_back": test_slot_back_to_back();
"rl1_shared_child": test_rl1_shared_child();
"link_before_child": test_link_before_child();
"write_meets_key": test_write_meets_key();
"slot_marker_target": test_slot_marker_target();
"axi_random": test_axi_random();
"reset_traffic": test_reset_traffic();
`else
// Directed top-level tests

typedef struct {
  int unsigned length;
  logic [SuffixWidth-1:0] suffix;
  int unsigned payload;
} dt_entry_t;

// Bucket indices of one review tree
typedef struct {
  int unsigned vrf;
  int unsigned root;
  int unsigned upper0;
  int unsigned upper1;
  int unsigned route0;
  int unsigned shared;
  int unsigned default1;
  int unsigned branch5;
  int unsigned split64;
  int unsigned split32;
} dt_tree_t;

localparam int unsigned DtLevel3Rows = Level3Buckets / MacroRowWords;
localparam int unsigned DtRouteRows = RouteBuckets / MacroRowWords;
localparam int unsigned DtVrfTable = 5;
localparam int unsigned DtFillerVrf = 1000;

// Flip requests served through the hierarchy
int unsigned dt_flip_level;
int unsigned dt_flip_index;
int unsigned dt_flip_position;
event dt_flip_request;

`ifndef CAY_USE_MACROS
// Flip one stored bit in the flop model of a level row or of the VRF table. The
// model keeps each word XOR an address pattern, so one flipped flop flips
// exactly that stored bit. The paths follow the instance names of the top, the
// front end, the levels and the RAM wrappers.
always @(dt_flip_request) begin
  case (dt_flip_level)
    1:
    u_dut.u_level1.gen_row[0].u_sram.u_array.gen_flops.mem_q[dt_flip_index][dt_flip_position] ^=
        1'b1;
    2:
    u_dut.u_level2.gen_row[0].u_sram.u_array.gen_flops.mem_q[dt_flip_index][dt_flip_position] ^=
        1'b1;
    DtVrfTable:
    u_dut.u_frontend.u_vrf_table.u_array.gen_flops.mem_q[dt_flip_index][dt_flip_position] ^= 1'b1;
    default: ;
  endcase
end

for (genvar r = 0; r < DtLevel3Rows; r++) begin : gen_dt_flip_level3
  always @(dt_flip_request) begin
    if (dt_flip_level == 3 && dt_flip_index / MacroRowWords == r) begin
      u_dut.u_level3.gen_row[r].u_sram.u_array.gen_flops.mem_q[dt_flip_index % MacroRowWords][dt_flip_position] ^= 1'b1;
    end
  end
end

for (genvar r = 0; r < DtRouteRows; r++) begin : gen_dt_flip_route
  always @(dt_flip_request) begin
    if (dt_flip_level == LevelRoute && dt_flip_index / MacroRowWords == r) begin
      u_dut.u_route.gen_row[r].u_sram.u_array.gen_flops.mem_q[dt_flip_index % MacroRowWords][dt_flip_position] ^= 1'b1;
    end
  end
end
`else
// Flip the stored bit in the macro model that holds it, 256 bits of a level word to a macro.
// The macro models keep each word XOR an address pattern as the flop model does.
localparam int unsigned DtMacroBits = 256;
localparam int unsigned DtUpperColumns = UpperWordBits / DtMacroBits;
localparam int unsigned DtRouteColumns = RouteWordBits / DtMacroBits;

`define CAY_ROUTE_TB_FLIP_MACROS(level_path, level, rows, columns, shape) \
for (genvar r = 0; r < rows; r++) begin : gen_dt_flip_row \
  for (genvar c = 0; c < columns; c++) begin : gen_dt_flip_column \
    always @(dt_flip_request) begin \
      if (dt_flip_level == level && dt_flip_index / MacroRowWords == r && \
          dt_flip_position / DtMacroBits == c) begin \
        level_path.gen_row[r].u_sram.u_array.gen_macros.gen_row[0].gen_column[c].shape.u_macro.u_model.mem_q[dt_flip_index % MacroRowWords][dt_flip_position % DtMacroBits] ^= 1'b1; \
      end \
    end \
  end \
end

if (1) begin : gen_dt_flip_level1
  `CAY_ROUTE_TB_FLIP_MACROS(u_dut.u_level1, 1, 1, DtUpperColumns, gen_short)
end
if (1) begin : gen_dt_flip_level2
  `CAY_ROUTE_TB_FLIP_MACROS(u_dut.u_level2, 2, 1, DtUpperColumns, gen_wide)
end
if (1) begin : gen_dt_flip_level3
  `CAY_ROUTE_TB_FLIP_MACROS(u_dut.u_level3, 3, DtLevel3Rows, DtUpperColumns, gen_wide)
end
if (1) begin : gen_dt_flip_route
  `CAY_ROUTE_TB_FLIP_MACROS(u_dut.u_route, LevelRoute, DtRouteRows, DtRouteColumns, gen_wide)
end
`undef CAY_ROUTE_TB_FLIP_MACROS

always @(dt_flip_request) begin
  if (dt_flip_level == DtVrfTable) begin
    u_dut.u_frontend.u_vrf_table.u_array.gen_macros.gen_row[0].gen_column[0].gen_narrow.u_macro.u_model.mem_q[dt_flip_index][dt_flip_position] ^= 1'b1;
  end
end
`endif

task automatic dt_flip(input int unsigned level, input int unsigned index,
                       input int unsigned position);
  dt_flip_level = level;
  dt_flip_index = index;
  dt_flip_position = position;
  ->dt_flip_request;
  #1;
endtask

// Register access
task automatic dt_read(input logic [AxiAddrWidth-1:0] addr, output logic [31:0] value);
  logic [1:0] resp;
  axi_read(addr, value, resp);
  check(resp == RespOkay, $sformatf("read of 0x%03h answered %0d", addr, resp));
endtask

task automatic dt_write(input logic [AxiAddrWidth-1:0] addr, input logic [31:0] value);
  logic [1:0] resp;
  axi_write(addr, value, resp);
  check(resp == RespOkay, $sformatf("write of 0x%03h answered %0d", addr, resp));
endtask

task automatic dt_expect(input logic [AxiAddrWidth-1:0] addr, input logic [31:0] want,
                         input string what);
  logic [31:0] value;
  dt_read(addr, value);
  check(value == want, $sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, want
        ));
endtask

// Recover from a command error as the specification orders it
task automatic dt_recover();
  logic [31:0] value;
  for (int attempt = 0; attempt < 8; attempt++) begin
    axi_wait_writes();
    engine_wait_idle();
    dt_read(RegStatus, value);
    if ((value & 32'(CommandErrorMask)) == 0) break;
    dt_write(RegStatus, value & 32'(CommandErrorMask));
    dt_read(RegStatus, value);
    if ((value & 32'(CommandErrorMask)) == 0) break;
  end
  check((value & 32'(CommandErrorMask)) == 0, "command error bits stay set after the clear");
  fifo_room_reset();
  staged_forget();
  dt_expect(RegFifoFree, CmdFifoDepth, "FIFO_FREE after the clear");
endtask

// Wait for the engine and compare STATUS with the error bits expected
task automatic dt_expect_status(input logic [31:0] want, input string what);
  axi_wait_writes();
  engine_wait_idle();
  dt_expect(RegStatus, want, what);
endtask

// Build bucket images
function automatic dt_entry_t dt_route_entry(input addr_t prefix, input int unsigned length,
                                             input int unsigned pivot, input int unsigned payload);
  dt_entry_t entry;
  entry.length  = length;
  entry.suffix  = window_of(mask_addr(prefix, length), pivot);
  entry.payload = payload;
  return entry;
endfunction

function automatic dt_entry_t dt_raw_entry(input int unsigned length, input int unsigned payload);
  dt_entry_t entry;
  entry.length  = length;
  entry.suffix  = {$urandom, $urandom};
  entry.payload = payload;
  return entry;
endfunction

function automatic image_t dt_image(input int unsigned level, input int unsigned pivot,
                                    input dt_entry_t entries[$]);
  image_t image;
  int unsigned count;
  count = level_entries(level);
  image = '0;
  for (int unsigned e = 0; e < count; e++) begin
    cay_route_entry_t entry;
    if (e < entries.size()) begin
      entry.length  = LengthWidth'(entries[e].length);
      entry.suffix  = entries[e].suffix;
      entry.payload = PayloadWidth'(entries[e].payload);
    end else begin
      entry.length  = EmptyLength;
      entry.suffix  = '0;
      entry.payload = '0;
    end
    image[EntryBits*e+:EntryBits] = entry;
  end
  image[EntryBits*count+:LengthWidth] = LengthWidth'(pivot);
  return image;
endfunction

// Stored form of an image, with parity and only the level's word
function automatic image_t dt_stored(input int unsigned level, input image_t image);
  return with_parity(image, level);
endfunction

task automatic dt_expect_bucket(input int unsigned level, input int unsigned index,
                                input image_t want, input string what);
  image_t seen;
  read_bucket(level, index, seen);
  if (seen != want) begin
    fail($sformatf(
         "%s: level %0d bucket %0d reads back different bits %0h", what, level, index, seen ^ want
         ));
  end
endtask

// Read the whole read-back register
task automatic dt_readback(output image_t image);
  int unsigned ids[$];
  for (int unsigned k = 0; k < StagingWords; k++) begin
    ids.push_back(axi_read_post(RegReadbackBase + AxiAddrWidth'(4 * k)));
  end
  while (axi_read_answered <= ids[$]) @(posedge clk);
  image = '0;
  foreach (ids[k]) begin
    image[RegWidth*k+:RegWidth] = axi_read_data[ids[k]];
    axi_read_data.delete(ids[k]);
    axi_read_resp.delete(ids[k]);
  end
endtask

// Wait for every scripted key and its result
task automatic dt_settle();
  while (key_script.size() != 0) @(posedge clk);
  wait_cycles(2 * Latency);
endtask

// Keys to a fixed set of addresses, mixed into the source while a flag is set
bit dt_review_on = 1'b0;

task automatic dt_review_keys(input int unsigned vrf, input addr_t addrs[$]);
  dt_review_on = 1'b1;
  fork
    begin
      while (dt_review_on) begin
        if (key_script.size() < 4) send_key(vrf, addrs[$urandom_range(addrs.size()-1)]);
        @(posedge clk);
      end
    end
  join_none
endtask

// Write a bucket and wait for it
task automatic dt_write_bucket(input int unsigned level, input int unsigned index,
                               input image_t image);
  write_bucket(level, index, image);
  engine_wait_idle();
endtask

// Parity errors at every table
function automatic logic [31:0] dt_where(input int unsigned table_code, input int unsigned index);
  return (32'(table_code) << 16) | 32'(index);
endfunction

task automatic dt_parity_keys(input int unsigned vrf, input int unsigned count);
  for (int unsigned k = 0; k < count; k++) send_key(vrf, {$urandom, $urandom, $urandom, $urandom});
  dt_settle();
endtask

task automatic dt_error_site(input int unsigned site, output int unsigned vrf,
                             output int unsigned level, output int unsigned index,
                             output int unsigned position, output logic [31:0] where);
  if (site < 4) begin
    vrf = 4 - site;
    level = host.trees[vrf].start_level;
    index = host.trees[vrf].root.index;
    position = $urandom_range(0, level_word_bits(level) - 1);
    where = dt_where(level - 1, index);
  end else begin
    vrf = 2;
    level = DtVrfTable;
    index = vrf;
    position = $urandom_range(0, VrfEntryBits - 1);
    where = dt_where(TableVrf, vrf);
  end
endtask

task automatic test_parity_errors();
  int unsigned vrfs[$];
  int unsigned keys = 4;
  logic [31:0] first_where;
  logic [31:0] value;
  longint unsigned errors_before;
  int unsigned count;
  load_level_shapes(1'b1);
  key_script.delete();
  for (int unsigned vrf = 1; vrf <= 4; vrf++) begin
    check(host.trees.exists(vrf), $sformatf("vrf %0d not loaded", vrf));
  end
  dt_write(RegIrqEnable, 32'(1) << StatusParityBit);
  vrfs = '{DtFillerVrf};
  traffic_start(vrfs, 50, 100);
  sb_accept_error = 1'b1;

  // Check the error at every table, the first location kept while the bit is set
  count = 0;
  for (int unsigned site = 0; site < 5; site++) begin
    int unsigned vrf;
    int unsigned level;
    int unsigned index;
    int unsigned position;
    logic [31:0] where;
    dt_error_site(site, vrf, level, index, position, where);
    if (site == 0) first_where = where;
    note($sformatf(
         "parity error at table %0d index %0d bit %0d, keys of vrf %0d", level, index, position, vrf
         ));
    errors_before = sb_status_count[StatusError];
    dt_flip(level, index, position);
    dt_parity_keys(vrf, keys);
    dt_flip(level, index, position);
    count += keys;
    check(sb_status_count[StatusError] - errors_before == keys, $sformatf(
          "%0d of %0d keys ended with ERROR", sb_status_count[StatusError] - errors_before, keys));
    dt_expect(RegParityCount, 32'(count), "PARITY_COUNT");
    dt_expect(RegStatus, 32'(1) << StatusParityBit, "STATUS after a parity error");
    dt_expect(RegParityWhere, first_where, "PARITY_WHERE keeps the first error");
    check(irq, "irq_o low with the parity bit set and enabled");
  end

  // Clear, and check the location of each error alone
  dt_write(RegStatus, 32'(1) << StatusParityBit);
  dt_expect(RegStatus, 0, "STATUS after the parity clear");
  wait_cycles(2);
  check(!irq, "irq_o high after the clear");
  for (int unsigned site = 0; site < 5; site++) begin
    int unsigned vrf;
    int unsigned level;
    int unsigned index;
    int unsigned position;
    logic [31:0] where;
    dt_error_site(site, vrf, level, index, position, where);
    dt_flip(level, index, position);
    dt_parity_keys(vrf, 1);
    dt_flip(level, index, position);
    count++;
    dt_expect(RegParityWhere, where, "PARITY_WHERE of a lone error");
    dt_expect(RegStatus, 32'(1) << StatusParityBit, "STATUS after a lone parity error");
    dt_write(RegStatus, 32'(1) << StatusParityBit);
  end
  dt_expect(RegParityCount, 32'(count), "PARITY_COUNT at the end");

  // Check that the restored words answer again
  sb_accept_error = 1'b0;
  for (int unsigned vrf = 1; vrf <= 4; vrf++) send_edges(vrf, 8);
  dt_settle();
  drain();
  dt_read(RegStatus, value);
  check(value == 0, $sformatf("STATUS 0x%08h after the restored words", value));
endtask

// A parity error that meets the clear of the parity bit
longint unsigned dt_key_cycle = 0;
bit dt_key_armed = 1'b0;
int unsigned dt_key_vrf = 0;
longint unsigned dt_status_cycle = 0;
bit dt_status_armed = 1'b0;
bit dt_status_aw = 1'b0;
bit dt_status_w = 1'b0;

longint unsigned dt_ar_log[$];
bit dt_ar_logging = 1'b0;

always @(posedge clk) begin : dt_handshakes
  if (dt_ar_logging && arvalid && arready) dt_ar_log.push_back(cycle);
  if (dt_key_armed && key_valid && key_ready && key.vrf == VrfWidth'(dt_key_vrf)) begin
    dt_key_cycle = cycle;
    dt_key_armed = 1'b0;
  end
  if (dt_status_armed) begin
    if (awvalid && awready && awaddr == RegStatus) dt_status_aw = 1'b1;
    if (wvalid && wready) dt_status_w = 1'b1;
    if (dt_status_aw && dt_status_w) begin
      dt_status_cycle = cycle;
      dt_status_armed = 1'b0;
    end
  end
end

task automatic test_parity_clear_race();
  int unsigned vrfs[$];
  int unsigned first_index;
  int unsigned second_index;
  logic [31:0] first_where;
  logic [31:0] second_where;
  int set_last = -1000;
  int clear_first = 1000;
  int trials_set = 0;
  int trials_clear = 0;
  int meetings = 0;
  int counted;
  int meet;
  int unsigned poll_ids[$];
  logic [31:0] count_before;
  load_level_shapes(1'b1);
  key_script.delete();
  axi_valid_gap_percent = 0;
  axi_bready_percent = 100;
  axi_rready_percent = 100;
  first_index = host.trees[1].root.index;
  second_index = host.trees[2].root.index;
  first_where = dt_where(host.trees[1].start_level - 1, first_index);
  second_where = dt_where(host.trees[2].start_level - 1, second_index);
  dt_flip(host.trees[1].start_level, first_index, 5);
  dt_flip(host.trees[2].start_level, second_index, 7);
  vrfs = '{DtFillerVrf};
  traffic_start(vrfs, 0, 100);
  sb_accept_error = 1'b1;

  // Sweep the clear across the error, one cycle at a time
  for (int unsigned gap = 20; gap <= 40; gap++) begin
    logic [31:0] status;
    logic [31:0] where;
    int delta;
    bit set;

    // Set the bit by an error at the first bucket
    dt_write(RegStatus, 32'(1) << StatusParityBit);
    dt_parity_keys(1, 1);
    dt_expect(RegParityWhere, first_where, "PARITY_WHERE before the trial");

    // Send the second error, poll PARITY_COUNT once a cycle and send the clear
    dt_read(RegParityCount, count_before);
    dt_key_vrf   = 2;
    dt_key_armed = 1'b1;
    send_key(2, '0);
    while (dt_key_armed) @(posedge clk);
    dt_ar_log.delete();
    dt_ar_logging = 1'b1;
    poll_ids.delete();
    for (int unsigned k = 0; k < 2 * Latency; k++)
    poll_ids.push_back(axi_read_post(RegParityCount));
    wait_cycles(gap);
    dt_status_aw = 1'b0;
    dt_status_w = 1'b0;
    dt_status_armed = 1'b1;
    void'(axi_post(RegStatus, 32'(1) << StatusParityBit));
    while (dt_status_armed) @(posedge clk);
    wait_cycles(3 * Latency);
    axi_wait_writes();
    while (axi_read_answered <= poll_ids[$]) @(posedge clk);
    dt_ar_logging = 1'b0;

    // Find the cycle whose end counted the error: the first poll that sees it
    // was accepted in that cycle and executed in the next
    counted = -1;
    foreach (poll_ids[k]) begin
      if (counted < 0 && axi_read_data[poll_ids[k]] != count_before && k > 0 &&
          k < dt_ar_log.size() && dt_ar_log[k] == dt_ar_log[k-1] + 1) begin
        counted = int'(dt_ar_log[k]);
      end
      axi_read_data.delete(poll_ids[k]);
      axi_read_resp.delete(poll_ids[k]);
    end
    check(counted >= 0, "no poll of PARITY_COUNT pins the cycle of the error");
    dt_read(RegStatus, status);
    dt_read(RegParityWhere, where);
    delta = int'(dt_status_cycle) - int'(dt_key_cycle);
    set   = status[StatusParityBit];

    // Compare the clear's execute cycle with the error's
    meet  = int'(dt_status_cycle) + 1 - counted;
    if (meet == 0) meetings++;
    if (meet <= 0) begin
      check(set && where == second_where, $sformatf(
            "clear %0d cycles from the error: parity %0b, PARITY_WHERE 0x%05h", meet, set, where));
    end else begin
      check(!set && where == first_where, $sformatf(
            "clear %0d cycles after the error: parity %0b, PARITY_WHERE 0x%05h", meet, set, where));
    end
    note($sformatf(
         "clear accepted %0d cycles after the key, executed %0d after the error: parity %0b, PARITY_WHERE 0x%05h",
         delta,
         meet,
         set,
         where
         ));
    if (set) begin
      trials_set++;
      if (delta > set_last) set_last = delta;
      check(where == second_where, $sformatf(
            "parity bit set %0d cycles after the key, but PARITY_WHERE 0x%05h is not the new error",
            delta,
            where
            ));
    end else begin
      trials_clear++;
      if (delta < clear_first) clear_first = delta;
      check(where == first_where, $sformatf("PARITY_WHERE 0x%05h changed with the bit clear", where
            ));
    end
  end
  check(trials_set != 0 && trials_clear != 0, "the sweep never crossed the error");
  check(meetings != 0, "no trial put the clear in the cycle of the error");
  // A clear before the error leaves the new error set, a later one clears the bit
  check(set_last < clear_first, $sformatf(
        "outcomes not ordered by the clear's cycle: set up to %0d, cleared from %0d",
        set_last,
        clear_first
        ));
  dt_flip(host.trees[1].start_level, first_index, 5);
  dt_flip(host.trees[2].start_level, second_index, 7);
  dt_write(RegStatus, 32'(1) << StatusParityBit);
  sb_accept_error = 1'b0;
  drain();
endtask

// Command errors: opcode, range on every level, discard while halted, clear and flush
task automatic dt_expect_vrf(input int unsigned vrf, input logic [VrfEntryBits-1:0] want,
                             input string what);
  logic [VrfEntryBits-1:0] entry;
  read_vrf(vrf, entry);
  check(entry == want, $sformatf("%s: vrf %0d entry 0x%05h, expected 0x%05h", what, vrf, entry, want
        ));
endtask

task automatic test_cmd_errors();
  int unsigned opcodes[$] = '{0, 5, 7, 15};
  logic [31:0] halted = (32'(1) << StatusDiscardedBit);
  image_t zero_image;
  dt_write(RegIrqEnable, 32'(CommandErrorMask));

  // Check invalid opcodes, with a command behind each that must be discarded
  foreach (opcodes[i]) begin
    logic [31:0] word;
    word = command_word(OpWriteVrf, LevelRoute, 7, 50, 1'b1);
    word[OpcodeWidth-1:0] = OpcodeWidth'(opcodes[i]);
    cmd_word(word);
    cmd_write_vrf(50, 1'b1, LevelRoute, 7);
    dt_expect_status((32'(1) << StatusInvalidCommandBit) | halted, $sformatf(
                     "STATUS after opcode %0d", opcodes[i]));
    check(irq, "irq_o low with a command error enabled");
    dt_recover();
    wait_cycles(2);
    check(!irq, "irq_o high after the clear");
    dt_expect_vrf(50, '0, "VRF written behind an invalid opcode");
  end

  // Check the range of every bucket command and of WRITE_VRF at every level
  for (int unsigned level = 1; level <= LevelRoute; level++) begin
    int unsigned indices[$];
    indices = '{level_count(level), level_count(level) + 1, (1 << BucketIndexWidth) - 1};
    foreach (indices[i]) begin
      cmd_write_bucket(level, indices[i]);
      dt_expect_status(32'(1) << StatusRangeBit, $sformatf(
                       "WRITE_BUCKET level %0d index %0d", level, indices[i]));
      dt_recover();
      cmd_read_bucket(level, indices[i]);
      dt_expect_status(32'(1) << StatusRangeBit, $sformatf(
                       "READ_BUCKET level %0d index %0d", level, indices[i]));
      dt_recover();
      cmd_write_vrf(51, 1'b1, level, indices[i]);
      cmd_write_vrf(52, 1'b1, level, 0);
      dt_expect_status((32'(1) << StatusRangeBit) | halted, $sformatf(
                       "WRITE_VRF level %0d index %0d", level, indices[i]));
      dt_recover();
      dt_expect_vrf(51, '0, "VRF written out of range");
      dt_expect_vrf(52, '0, "VRF written behind a range error");
    end

    // Take the last index of the level
    cmd_write_vrf(53, 1'b1, level, level_count(level) - 1);
    dt_expect_status(0, $sformatf("WRITE_VRF at the last index of level %0d", level));
    dt_expect_vrf(53, vrf_word(1'b1, level, level_count(level) - 1), "last index");
  end

  // An entry written not valid takes any index
  cmd_word(command_word(OpWriteVrf, 1, (1 << BucketIndexWidth) - 1, 53, 1'b0));
  dt_expect_status(0, "WRITE_VRF not valid with a large index");
  dt_expect_vrf(53, '0, "VRF written not valid");

  // Check that DATA behind an error is discarded and the clear empties the staging buffer
  cmd_word(command_word(OpWriteVrf, 1, Level1Buckets, 54, 1'b1));
  for (int unsigned k = 0; k < RouteWordBits / RegWidth; k++) cmd_data(k, $urandom);
  cmd_write_bucket(LevelRoute, 20470);
  dt_expect_status((32'(1) << StatusRangeBit) | halted, "DATA behind a range error");
  dt_recover();
  cmd_write_bucket(LevelRoute, 20470);
  dt_expect_status(0, "WRITE_BUCKET of the flushed staging buffer");
  zero_image = dt_stored(LevelRoute, '0);
  dt_expect_bucket(LevelRoute, 20470, zero_image, "staging buffer after the flush");

  // Check that the engine works after every recovery
  cmd_write_vrf(55, 1'b1, 3, 1000);
  dt_expect_status(0, "WRITE_VRF after the errors");
  dt_expect_vrf(55, vrf_word(1'b1, 3, 1000), "WRITE_VRF after the errors");

  // Keep a command written right behind the clearing write
  axi_valid_gap_percent = 0;
  axi_bready_percent = 100;
  cmd_word(command_word(cay_route_op_e'(0), 1, 0));
  dt_expect_status(32'(1) << StatusInvalidCommandBit, "invalid opcode before a quick clear");
  void'(axi_post(RegStatus, 32'(CommandErrorMask)));
  void'(axi_post(RegCmd, command_word(OpWriteVrf, LevelRoute, 9, 56, 1'b1)));
  dt_expect_status(0, "command behind the clearing write");
  fifo_room_reset();
  staged_forget();
  dt_expect_vrf(56, vrf_word(1'b1, LevelRoute, 9), "command behind the clearing write");

  // Clear bits that are not set while commands wait, which flushes nothing
  for (int k = 0; k < 10; k++) cmd_read_bucket(LevelRoute, 0);
  cmd_write_vrf(57, 1'b1, LevelRoute, 10);
  void'(axi_post(RegStatus, 32'h3f));
  dt_expect_status(0, "STATUS after clearing bits that were clear");
  dt_expect_vrf(57, vrf_word(1'b1, LevelRoute, 10), "command queued across a clear of clear bits");
  axi_valid_gap_percent = 20;
  axi_bready_percent = 80;

  // Reject an upper bucket without its default child, with irq
  begin
    dt_entry_t entries[$];
    entries = '{dt_raw_entry(48, 1), dt_raw_entry(40, 2)};
    write_bucket(1, 5, dt_image(1, 32, entries));
    dt_expect_status(32'(1) << StatusInvalidBucketBit, "upper bucket without its default child");
    check(irq, "irq_o low with the invalid bucket bit set and enabled");
    dt_recover();
  end

  // Keep irq low for a disabled bit
  dt_write(RegIrqEnable, 0);
  cmd_word(command_word(cay_route_op_e'(0), 1, 0));
  dt_expect_status(32'(1) << StatusInvalidCommandBit, "invalid opcode with irq disabled");
  check(!irq, "irq_o high with every enable clear");
  dt_recover();
endtask

// Form rules at every level: each bad image is rejected and nothing is written
task automatic dt_form_case(input int unsigned level, input int unsigned index,
                            input image_t stored, input int unsigned pivot,
                            input dt_entry_t entries[$], input string rule);
  write_bucket(level, index, dt_image(level, pivot, entries));
  dt_expect_status(32'(1) << StatusInvalidBucketBit, $sformatf("level %0d, %s", level, rule));
  dt_recover();
  dt_expect_bucket(level, index, stored, $sformatf("level %0d after %s", level, rule));
endtask

task automatic test_form_errors();
  for (int unsigned level = 1; level <= LevelRoute; level++) begin
    dt_entry_t entries[$];
    image_t good;
    image_t stored;
    int unsigned next_count;
    int unsigned index;
    index = level == 1 ? 60 : level == 2 ? 250 : level == 3 ? 1020 : 20400;
    next_count = level < LevelRoute ? level_count(level + 1) : 1 << PayloadWidth;

    // Write a good bucket first
    entries = '{dt_raw_entry(96, 1), dt_raw_entry(40, 2), dt_raw_entry(32, 3)};
    good = dt_image(level, 32, entries);
    dt_write_bucket(level, index, good);
    stored = dt_stored(level, good);
    dt_expect_bucket(level, index, stored, "good bucket");

    // Check the rules of every level
    entries = '{dt_raw_entry(129, 1), dt_raw_entry(32, 2)};
    dt_form_case(level, index, stored, 129, entries, "pivot past 128");
    entries = '{dt_raw_entry(130, 1), dt_raw_entry(64, 2)};
    dt_form_case(level, index, stored, 64, entries, "length past 128");
    entries = '{dt_raw_entry(48, 1), dt_raw_entry(EmptyLength, 2), dt_raw_entry(32, 3)};
    dt_form_case(level, index, stored, 32, entries, "valid entry after an empty one");
    entries = '{dt_raw_entry(40, 1), dt_raw_entry(48, 2), dt_raw_entry(32, 3)};
    dt_form_case(level, index, stored, 32, entries, "lengths not in order");
    entries = '{dt_raw_entry(97, 1), dt_raw_entry(32, 2)};
    dt_form_case(level, index, stored, 32, entries, "length past P + 64");
    entries = '{dt_raw_entry(65, 1), dt_raw_entry(0, 2)};
    dt_form_case(level, index, stored, 0, entries, "length past 64 at P = 0");

    // Check the upper-level rules, the default child first
    if (level < LevelRoute) begin
      entries = '{dt_raw_entry(48, 1), dt_raw_entry(40, 2)};
      dt_form_case(level, index, stored, 32, entries, "no default child");
      entries = '{dt_raw_entry(48, 1)};
      dt_form_case(level, index, stored, 32, entries, "single entry longer than P");
      entries = '{dt_raw_entry(48, 1), dt_raw_entry(32, 2), dt_raw_entry(16, 3)};
      dt_form_case(level, index, stored, 32, entries, "length below P");
      entries = {};
      dt_form_case(level, index, stored, 32, entries, "no valid entry");
      entries = '{dt_raw_entry(48, next_count), dt_raw_entry(32, 2)};
      dt_form_case(level, index, stored, 32, entries, "payload past the next level");
      entries = '{dt_raw_entry(48, 1), dt_raw_entry(32, 32'hffff)};
      dt_form_case(level, index, stored, 32, entries, "default child past the next level");

      // Take the largest payload and P = 128
      entries = '{dt_raw_entry(128, next_count - 1)};
      good = dt_image(level, 128, entries);
      dt_write_bucket(level, index, good);
      dt_expect_status(0, "upper bucket at P = 128");
      stored = dt_stored(level, good);
      dt_expect_bucket(level, index, stored, "upper bucket at P = 128");
    end else begin
      // Take defaults below P, an empty bucket and any next hop at the route level
      entries = '{dt_raw_entry(64, 16'hffff), dt_raw_entry(16, 0), dt_raw_entry(0, 5)};
      good = dt_image(level, 48, entries);
      dt_write_bucket(level, index, good);
      dt_expect_status(0, "route bucket with defaults");
      dt_expect_bucket(level, index, dt_stored(level, good), "route bucket with defaults");
      entries = {};
      good = dt_image(level, 100, entries);
      dt_write_bucket(level, index, good);
      dt_expect_status(0, "empty route bucket");
      dt_expect_bucket(level, index, dt_stored(level, good), "empty route bucket");
    end
  end
endtask

// FIFO overflow in the middle of a bucket's DATA words
task automatic test_overflow_mid_data();
  int unsigned vrf = 60;
  int unsigned new_vrf = 61;
  int unsigned index = 20100;
  int unsigned vrfs[$];
  int unsigned data_ids[$];
  int dropped = -1;
  dt_entry_t entries[$];
  image_t old_image;
  image_t new_image;
  cay_route_table old_routes;
  cay_route_table routes;
  cay_route_change change;
  int unsigned window;

  // Link a live bucket that answers hop 11 for every address
  entries   = '{dt_route_entry('0, 0, 0, 11)};
  old_image = dt_image(LevelRoute, 0, entries);
  dt_write_bucket(LevelRoute, index, old_image);
  old_routes = new();
  old_routes.add('0, 0, 16'd11);
  vrfs = '{vrf, new_vrf};
  traffic_start(vrfs, 0, 100);
  dt_link_vrf(vrf, LevelRoute, index, old_routes);
  routes = new();
  routes.add(128'h2001_0db8 << 96, 32, 16'd12);
  routes.add('0, 0, 16'd13);
  entries = '{dt_route_entry(128'h2001_0db8 << 96, 32, 0, 12), dt_route_entry('0, 0, 0, 13)};
  new_image = dt_image(LevelRoute, 0, entries);

  // Push slow reads, then the bucket's new image in place and a second link, one write per cycle
  axi_valid_gap_percent = 0;
  axi_bready_percent = 100;
  axi_posted_okay_only = 1'b0;
  for (int k = 0; k < 40; k++) begin
    axi_want_resp[axi_write_issued] = 1'b1;
    void'(axi_post(RegCmd, command_word(OpReadBucket, LevelRoute, 0)));
  end
  for (int unsigned k = 0; k < RouteWordBits / RegWidth; k++) begin
    axi_want_resp[axi_write_issued] = 1'b1;
    data_ids.push_back(axi_post(RegDataBase + AxiAddrWidth'(4 * k), new_image[RegWidth*k+:RegWidth]
                       ));
  end
  axi_want_resp[axi_write_issued] = 1'b1;
  void'(axi_post(RegCmd, command_word(OpWriteBucket, LevelRoute, index)));
  axi_want_resp[axi_write_issued] = 1'b1;
  void'(axi_post(RegCmd, command_word(OpWriteVrf, LevelRoute, index, new_vrf, 1'b1)));
  axi_wait_writes();
  foreach (data_ids[k]) begin
    if (dropped < 0 && axi_resp_of[data_ids[k]] == RespSlverr) dropped = k;
  end
  note($sformatf("first DATA word dropped: %0d", dropped));
  check(dropped > 0 && dropped < RouteWordBits / RegWidth - 1,
        "no overflow in the middle of the DATA words");
  engine_wait_idle();
  dt_expect(RegStatus, (32'(1) << StatusOverflowBit) | (32'(1) << StatusDiscardedBit),
            "STATUS after the overflow");

  // Check that nothing behind the drop was written, by lookups while halted and then by reading
  wait_cycles(300);
  dt_recover();
  axi_posted_okay_only = 1'b1;
  dt_expect_bucket(LevelRoute, index, dt_stored(LevelRoute, old_image), "bucket behind the drop");
  dt_expect_vrf(new_vrf, '0, "link behind the drop");

  // Send both changes again
  change = new();
  change.vrf = vrf;
  change.whole = 1'b1;
  change.valid = 1'b1;
  change.table_new = routes;
  ref_model.begin_change(change);
  window = window_open(1'b1);
  write_bucket(LevelRoute, index, new_image);
  engine_wait_idle();
  window_close(window);
  ref_model.commit();
  dt_link_vrf(new_vrf, LevelRoute, index, routes);
  send_key(vrf, 128'h2001_0db8 << 96);
  send_key(new_vrf, 128'h2001_0db9 << 96);
  wait_cycles(300);
  dt_expect(RegStatus, 0, "STATUS after the recovery");
  dt_expect_bucket(LevelRoute, index, dt_stored(LevelRoute, new_image),
                   "bucket after the recovery");
  drain();
endtask

// Slot commands back to back
task automatic test_slot_back_to_back();
  int unsigned vrfs[$];
  dt_entry_t entries[$];
  image_t images[3];
  image_t seen;
  image_t route_word;
  image_t want;
  logic [VrfEntryBits-1:0] vrf_entry;
  foreach (images[i]) begin
    entries   = '{dt_raw_entry(48 + i, i), dt_raw_entry(32, 100 + i)};
    images[i] = dt_image(3, 32, entries);
  end
  dt_write_bucket(3, 40, images[0]);
  dt_write_bucket(3, 41, images[1]);
  entries = '{dt_raw_entry(60, 9), dt_raw_entry(10, 8)};
  route_word = dt_image(LevelRoute, 20, entries);
  dt_write_bucket(LevelRoute, 20300, route_word);
  cmd_write_vrf(61, 1'b1, 2, 77);
  engine_wait_idle();
  vrfs = '{DtFillerVrf};
  traffic_start(vrfs, 0, 100);

  // Write one bucket and read its neighbour at once
  stage_image(3, images[2]);
  cmd_write_bucket(3, 40);
  cmd_read_bucket(3, 41);
  engine_wait_idle();
  dt_readback(seen);
  check(seen == dt_stored(3, images[1]), "READ_BUCKET 41 behind WRITE_BUCKET 40 read other bits");
  dt_expect_bucket(3, 40, dt_stored(3, images[2]), "WRITE_BUCKET 40 followed by a read");

  // Read the bucket just written
  stage_image(3, images[0]);
  cmd_write_bucket(3, 41);
  cmd_read_bucket(3, 41);
  engine_wait_idle();
  dt_readback(seen);
  check(seen == dt_stored(3, images[0]),
        "READ behind a WRITE of the same bucket is not the new word");

  // Read the route level and the VRF table back to back, in both orders
  cmd_read_bucket(LevelRoute, 20300);
  cmd_read_vrf(61);
  engine_wait_idle();
  dt_readback(seen);
  want = '0;
  want[VrfEntryBits-1:0] = vrf_word(1'b1, 2, 77);
  check(seen == want, $sformatf("READ_VRF behind READ_BUCKET: word 0 0x%08h", seen[31:0]));
  cmd_read_vrf(61);
  cmd_read_bucket(LevelRoute, 20300);
  engine_wait_idle();
  dt_readback(seen);
  check(seen == dt_stored(LevelRoute, route_word), "READ_BUCKET behind READ_VRF read other bits");

  // Read the route level and level 3 back to back
  cmd_read_bucket(LevelRoute, 20300);
  cmd_read_bucket(3, 40);
  engine_wait_idle();
  dt_readback(seen);
  check(seen == dt_stored(3, images[2]), "READ level 3 behind READ route level read other bits");
  read_vrf(61, vrf_entry);
  check(vrf_entry == vrf_word(1'b1, 2, 77), "VRF entry after the reads");
  drain();
endtask

// The review's tree: a VRF at level 2 whose level-3 buckets each have their own default child
function automatic addr_t dt_addr(input logic [63:0] high, input logic [63:0] low = '0);
  return {high, low};
endfunction

task automatic dt_write_review_tree(input dt_tree_t tree, output cay_route_table routes);
  dt_entry_t entries[$];
  routes = new();
  routes.add('0, 0, 16'd1);
  routes.add(dt_addr(64'h2001_0db8_0000_0000), 32, 16'd2);
  routes.add(dt_addr(64'h2001_0db8_0001_0000), 48, 16'd3);
  routes.add(dt_addr(64'h2001_0db8_0001_0005), 64, 16'd4);
  routes.add(dt_addr(64'h2001_0db8_0000_0007), 64, 16'd5);
  routes.add(dt_addr(64'h2001_0db8_0002_0000), 48, 16'd6);

  // Route buckets
  entries = '{dt_route_entry('0, 0, 0, 1)};
  dt_write_bucket(LevelRoute, tree.route0, dt_image(LevelRoute, 0, entries));
  entries = '{
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0007), 64, 32, 5),
      dt_route_entry(dt_addr(64'h2001_0db8_0002_0000), 48, 32, 6),
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0000), 32, 32, 2)
  };
  dt_write_bucket(LevelRoute, tree.shared, dt_image(LevelRoute, 32, entries));
  entries = '{dt_route_entry(dt_addr(64'h2001_0db8_0001_0000), 48, 48, 3)};
  dt_write_bucket(LevelRoute, tree.default1, dt_image(LevelRoute, 48, entries));
  entries = '{dt_route_entry(dt_addr(64'h2001_0db8_0001_0005), 64, 64, 4)};
  dt_write_bucket(LevelRoute, tree.branch5, dt_image(LevelRoute, 64, entries));

  // Level-3 buckets, each with its own default child
  entries = '{
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0000), 32, 0, tree.shared),
      dt_route_entry('0, 0, 0, tree.route0)
  };
  dt_write_bucket(3, tree.upper0, dt_image(3, 0, entries));
  entries = '{
      dt_route_entry(dt_addr(64'h2001_0db8_0001_0005), 64, 48, tree.branch5),
      dt_route_entry(dt_addr(64'h2001_0db8_0001_0000), 48, 48, tree.default1)
  };
  dt_write_bucket(3, tree.upper1, dt_image(3, 48, entries));

  // Root at level 2
  entries = '{
      dt_route_entry(dt_addr(64'h2001_0db8_0001_0000), 48, 0, tree.upper1),
      dt_route_entry('0, 0, 0, tree.upper0)
  };
  dt_write_bucket(2, tree.root, dt_image(2, 0, entries));
endtask

function automatic void dt_review_addresses(output addr_t addrs[$]);
  addrs = '{
      dt_addr(64'h2001_0db8_0001_0006, 64'h1),
      dt_addr(64'h2001_0db8_0001_ffff, 64'hffff),
      dt_addr(64'h2001_0db8_0001_0005, 64'h1),
      dt_addr(64'h2001_0db8_0000_0007, 64'h1),
      dt_addr(64'h2001_0db8_0000_0007, 64'h0001_0000_0000_0001),
      dt_addr(64'h2001_0db8_0002_0000, 64'h1),
      dt_addr(64'h2001_0db8_0003_0000, 64'h1),
      dt_addr(64'h2001_0db8_0009_0000, 64'h1),
      dt_addr(64'h3000_0000_0000_0000, 64'h1)
  };
endfunction

// Start a VRF on a tree written by the test
task automatic dt_link_vrf(input int unsigned vrf, input int unsigned level,
                           input int unsigned index, input cay_route_table routes);
  cay_route_change change;
  int unsigned window;
  change = new();
  change.vrf = vrf;
  change.whole = 1'b1;
  change.valid = 1'b1;
  change.table_new = routes;
  ref_model.begin_change(change);
  window = window_open(1'b1);
  cmd_write_vrf(vrf, 1'b1, level, index);
  engine_wait_idle();
  window_close(window);
  ref_model.commit();
  source_refresh();
endtask

// Split the shared bucket: children first and then the link, or the link first
task automatic dt_split(input dt_tree_t tree, input bit link_first);
  dt_entry_t entries[$];
  image_t split64;
  image_t split32;
  image_t link;
  cay_route_change change;
  int unsigned window;
  entries = '{
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0007, 64'h0001_0000_0000_0000), 80, 64, 7),
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0007), 64, 64, 5)
  };
  split64 = dt_image(LevelRoute, 64, entries);
  entries = '{
      dt_route_entry(dt_addr(64'h2001_0db8_0002_0000), 48, 32, 6),
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0000), 32, 32, 2)
  };
  split32 = dt_image(LevelRoute, 32, entries);
  entries = '{
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0007), 64, 0, tree.split64),
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0000), 32, 0, tree.split32),
      dt_route_entry('0, 0, 0, tree.route0)
  };
  link = dt_image(3, 0, entries);
  change = new();
  change.vrf = tree.vrf;
  change.announce(dt_addr(64'h2001_0db8_0000_0007, 64'h0001_0000_0000_0000), 80, 16'd7);
  ref_model.begin_change(change);
  window = window_open(1'b1);
  if (link_first) write_bucket(3, tree.upper0, link);
  write_bucket(LevelRoute, tree.split64, split64);
  write_bucket(LevelRoute, tree.split32, split32);
  if (!link_first) write_bucket(3, tree.upper0, link);
  engine_wait_idle();
  wait_cycles(2 * Latency);
  window_close(window);
  ref_model.commit();
  source_refresh();
endtask

// Reuse the freed shared bucket for a new branch
task automatic dt_reuse(input dt_tree_t tree);
  dt_entry_t entries[$];
  cay_route_change change;
  int unsigned window;
  image_t link;
  change = new();
  change.vrf = tree.vrf;
  change.announce(dt_addr(64'h2001_0db8_0009_0000), 48, 16'd8);
  ref_model.begin_change(change);
  window  = window_open(1'b1);
  entries = '{dt_route_entry(dt_addr(64'h2001_0db8_0009_0000), 48, 48, 8)};
  write_bucket(LevelRoute, tree.shared, dt_image(LevelRoute, 48, entries));
  entries = '{
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0007), 64, 0, tree.split64),
      dt_route_entry(dt_addr(64'h2001_0db8_0009_0000), 48, 0, tree.shared),
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0000), 32, 0, tree.split32),
      dt_route_entry('0, 0, 0, tree.route0)
  };
  link = dt_image(3, 0, entries);
  write_bucket(3, tree.upper0, link);
  engine_wait_idle();
  wait_cycles(2 * Latency);
  window_close(window);
  ref_model.commit();
  source_refresh();
endtask

function automatic dt_tree_t dt_tree(input int unsigned vrf, input int unsigned offset);
  dt_tree_t tree;
  tree.vrf = vrf;
  tree.root = 200 + offset;
  tree.upper0 = 900 + 2 * offset;
  tree.upper1 = 901 + 2 * offset;
  tree.route0 = 20000 + 8 * offset;
  tree.shared = 20001 + 8 * offset;
  tree.default1 = 20002 + 8 * offset;
  tree.branch5 = 20003 + 8 * offset;
  tree.split64 = 20004 + 8 * offset;
  tree.split32 = 20005 + 8 * offset;
  return tree;
endfunction

task automatic test_rl1_shared_child();
  dt_tree_t tree = dt_tree(70, 0);
  cay_route_table routes;
  addr_t addrs[$];
  int unsigned vrfs[$];
  dt_write_review_tree(tree, routes);
  vrfs = '{tree.vrf};
  traffic_start(vrfs, 0, 100);
  dt_review_addresses(addrs);
  dt_review_keys(tree.vrf, addrs);
  dt_link_vrf(tree.vrf, 2, tree.root, routes);
  wait_cycles(200);
  dt_split(tree, 1'b0);
  wait_cycles(200);
  dt_reuse(tree);
  wait_cycles(200);
  dt_review_on = 1'b0;
  drain();
endtask

// A host order that links before the children are written must be caught
task automatic test_link_before_child();
  dt_tree_t tree = dt_tree(71, 1);
  cay_route_table routes;
  addr_t addrs[$];
  int unsigned vrfs[$];
  dt_entry_t entries[$];
  int unsigned errors_before;
  int unsigned errors_caught;
  dt_write_review_tree(tree, routes);

  // Leave a stale bucket in the free places
  entries = '{dt_route_entry('0, 0, 0, 99)};
  dt_write_bucket(LevelRoute, tree.split64, dt_image(LevelRoute, 0, entries));
  dt_write_bucket(LevelRoute, tree.split32, dt_image(LevelRoute, 0, entries));
  vrfs = '{tree.vrf};
  traffic_start(vrfs, 0, 100);
  dt_review_addresses(addrs);
  dt_review_keys(tree.vrf, addrs);
  dt_link_vrf(tree.vrf, 2, tree.root, routes);
  wait_cycles(200);
  check(error_count == 0, "errors before the wrong order");
  errors_before = error_count;
  note("the next errors are expected: the host links before it writes the children");
  dt_split(tree, 1'b1);
  errors_caught = error_count - errors_before;
  note($sformatf("scoreboard flagged %0d misrouted keys", errors_caught));
  error_count = errors_before;
  check(errors_caught != 0, "the scoreboard did not catch the link before its children");
  dt_review_on = 1'b0;
  drain();
endtask

// Writes meeting keys on the same bucket and VRF entry
task automatic dt_next_hop_change(input int unsigned vrf, input int unsigned index,
                                  input int unsigned hop, input bit vrf_first,
                                  input int unsigned first_level);
  dt_entry_t entries[$];
  image_t image;
  cay_route_change change;
  int unsigned window;
  entries = '{
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0000), 32, 0, hop),
      dt_route_entry('0, 0, 0, 20)
  };
  image = dt_image(LevelRoute, 0, entries);
  change = new();
  change.vrf = vrf;
  change.announce(dt_addr(64'h2001_0db8_0000_0000), 32, hop_t'(hop));
  stage_image(LevelRoute, image);
  axi_wait_writes();
  engine_wait_idle();
  ref_model.begin_change(change);
  window = window_open(1'b1);

  // Put another slot command right ahead of the bucket write
  if (vrf_first) begin
    if (first_level == DtVrfTable) cmd_write_vrf(74, 1'b0, 1, 0);
    else cmd_read_bucket(first_level, 0);
  end
  cmd_write_bucket(LevelRoute, index);
  engine_wait_idle();
  wait_cycles(2 * Latency);
  window_close(window);
  ref_model.commit();
  source_refresh();
endtask

task automatic dt_meet_setup(input int unsigned vrf, input int unsigned index);
  dt_entry_t entries[$];
  cay_route_table routes;
  addr_t addrs[$];
  int unsigned vrfs[$];
  routes = new();
  routes.add(dt_addr(64'h2001_0db8_0000_0000), 32, 16'd21);
  routes.add('0, 0, 16'd20);
  entries = '{
      dt_route_entry(dt_addr(64'h2001_0db8_0000_0000), 32, 0, 21),
      dt_route_entry('0, 0, 0, 20)
  };
  dt_write_bucket(LevelRoute, index, dt_image(LevelRoute, 0, entries));
  vrfs = '{vrf};
  traffic_start(vrfs, 0, 100);
  addrs = '{dt_addr(64'h2001_0db8_0000_0000, 64'h1), dt_addr(64'h2001_0db9_0000_0000, 64'h1)};
  dt_review_keys(vrf, addrs);
  dt_link_vrf(vrf, LevelRoute, index, routes);
endtask

task automatic test_write_meets_key();
  int unsigned vrf = 72;
  int unsigned index = 20200;
  dt_entry_t entries[$];
  cay_route_table routes;
  dt_meet_setup(vrf, index);

  // Rewrite the bucket in place several times
  for (int unsigned k = 0; k < 6; k++) begin
    dt_next_hop_change(vrf, index, 22 + k, 1'b0, 0);
    wait_cycles($urandom_range(0, 40));
  end

  // Replace the VRF's tree by one VRF write
  for (int unsigned k = 0; k < 4; k++) begin
    int unsigned new_index = 20210 + k;
    routes = new();
    routes.add(dt_addr(64'h2001_0db8_0000_0000), 32, hop_t'(40 + k));
    routes.add('0, 0, hop_t'(50 + k));
    entries = '{
        dt_route_entry(dt_addr(64'h2001_0db8_0000_0000), 32, 0, 40 + k),
        dt_route_entry('0, 0, 0, 50 + k)
    };
    dt_write_bucket(LevelRoute, new_index, dt_image(LevelRoute, 0, entries));
    dt_link_vrf(vrf, LevelRoute, new_index, routes);
    wait_cycles($urandom_range(0, 40));
  end
  dt_review_on = 1'b0;
  drain();
endtask

// A slot command right behind another whose marker still runs toward the route level
task automatic test_slot_marker_target();
  int unsigned vrf = 73;
  int unsigned index = 20220;
  int unsigned firsts[$] = '{DtVrfTable, 1, 2, 3, DtVrfTable, 1};
  dt_meet_setup(vrf, index);
  foreach (firsts[k]) begin
    dt_next_hop_change(vrf, index, 30 + k, 1'b1, firsts[k]);
    wait_cycles($urandom_range(0, 20));
  end
  dt_review_on = 1'b0;
  drain();
endtask

// Response timing: every response two cycles after its acceptance with ready high
longint unsigned dt_aw_cycles[$];
longint unsigned dt_ar_cycles[$];
bit dt_timing_on = 1'b0;
int unsigned dt_timing_checked = 0;

always @(posedge clk) begin : dt_response_timing
  if (!rst_n) begin
    dt_aw_cycles.delete();
    dt_ar_cycles.delete();
  end else if (dt_timing_on && axi_bready_percent >= 100 && axi_rready_percent >= 100) begin
    if (awvalid && awready) dt_aw_cycles.push_back(cycle);
    if (arvalid && arready) dt_ar_cycles.push_back(cycle);
    if (bvalid && bready && dt_aw_cycles.size() != 0) begin
      longint unsigned accepted;
      accepted = dt_aw_cycles.pop_front();
      dt_timing_checked++;
      if (cycle != accepted + 2)
        fail($sformatf("write accepted %0d answered %0d", accepted, cycle));
    end
    if (rvalid && rready && dt_ar_cycles.size() != 0) begin
      longint unsigned accepted;
      accepted = dt_ar_cycles.pop_front();
      dt_timing_checked++;
      if (cycle != accepted + 2) fail($sformatf("read accepted %0d answered %0d", accepted, cycle));
    end
  end
end

// Random AXI handshakes, the one-per-cycle rate and the error responses
task automatic test_axi_random();
  logic [AxiAddrWidth-1:0] bad_reads[$] = '{
      12'h028,
      12'h100,
      12'h1fc,
      12'h600,
      12'hffc,
      12'h002,
      12'h401
  };
  logic [AxiAddrWidth-1:0] read_only[$] = '{
      RegId,
      RegVersion,
      RegEngine,
      RegFifoFree,
      RegLookups,
      RegParityCount,
      RegParityWhere,
      RegReadbackBase,
      RegReadbackBase + 12'h1fc
  };
  int unsigned write_ids[$];
  int unsigned read_ids[$];
  longint unsigned first_write;
  longint unsigned last_write;
  longint unsigned first_read;
  longint unsigned last_read;
  int unsigned count = 200;
  logic [31:0] value;
  logic [1:0] resp;

  // Check values and error responses under random handshakes
  for (int round = 0; round < 300; round++) begin
    int choice = $urandom_range(0, 5);
    logic [31:0] mask = $urandom;
    axi_valid_gap_percent = $urandom_range(0, 60);
    axi_bready_percent = $urandom_range(20, 100);
    axi_rready_percent = $urandom_range(20, 100);
    case (choice)
      0: begin
        axi_write(RegIrqEnable, mask, resp);
        check(resp == RespOkay, "IRQ_ENABLE write");
        axi_read(RegIrqEnable, value, resp);
        check(resp == RespOkay && value == (mask & 32'h3f), $sformatf(
              "IRQ_ENABLE reads 0x%08h after 0x%08h", value, mask));
      end
      1: begin
        logic [AxiAddrWidth-1:0] addr = bad_reads[$urandom_range(bad_reads.size()-1)];
        axi_read(addr, value, resp);
        check(resp == RespSlverr && value == 0, $sformatf(
              "read of unmapped 0x%03h: resp %0d data 0x%08h", addr, resp, value));
        axi_write(addr, mask, resp);
        check(resp == RespSlverr, $sformatf("write of unmapped 0x%03h: resp %0d", addr, resp));
      end
      2: begin
        logic [AxiAddrWidth-1:0] addr = read_only[$urandom_range(read_only.size()-1)];
        axi_write(addr, mask, resp);
        check(resp == RespSlverr, $sformatf("write of read-only 0x%03h: resp %0d", addr, resp));
      end
      3: begin
        axi_read(RegId, value, resp);
        check(resp == RespOkay && value == IdValue, "ID");
        axi_read(RegVersion, value, resp);
        check(resp == RespOkay && value == VersionValue, "VERSION");
      end
      4: begin
        logic [AxiAddrWidth-1:0] addr = ($urandom_range(
            0, 1
        ) == 0) ? RegCmd : RegDataBase + AxiAddrWidth'(4 * $urandom_range(
            0, 127
        ));
        axi_read(addr, value, resp);
        check(resp == RespOkay && value == 0, $sformatf(
              "read of 0x%03h: resp %0d data 0x%08h", addr, resp, value));
      end
      default: begin
        axi_read(RegFifoFree, value, resp);
        check(resp == RespOkay && value == CmdFifoDepth, "FIFO_FREE");
        axi_read(RegStatus, value, resp);
        check(resp == RespOkay && value == 0, $sformatf("STATUS 0x%08h", value));
      end
    endcase
  end
  dt_expect(RegStatus, 0, "STATUS after the SLVERR accesses");
  dt_write(RegIrqEnable, 0);

  // Measure one write and one read per cycle with every ready high
  axi_valid_gap_percent = 0;
  axi_bready_percent = 100;
  axi_rready_percent = 100;
  wait_cycles(10);
  dt_timing_checked = 0;
  dt_timing_on = 1'b1;
  for (int unsigned k = 0; k < count; k++) begin
    axi_want_resp[axi_write_issued] = 1'b1;
    write_ids.push_back(axi_post(RegIrqEnable, 32'(k)));
    read_ids.push_back(axi_read_post(RegId));
  end
  first_write = 0;
  first_read  = 0;
  fork
    begin
      int unsigned taken = 0;
      while (taken < count) begin
        @(posedge clk);
        if (awvalid && awready) begin
          if (taken == 0) first_write = cycle;
          last_write = cycle;
          taken++;
        end
      end
    end
    begin
      int unsigned taken = 0;
      while (taken < count) begin
        @(posedge clk);
        if (arvalid && arready) begin
          if (taken == 0) first_read = cycle;
          last_read = cycle;
          taken++;
        end
      end
    end
  join
  axi_wait_writes();
  while (axi_read_answered <= read_ids[$]) @(posedge clk);
  dt_timing_on = 1'b0;
  check(dt_timing_checked == 2 * count, $sformatf("%0d responses timed", dt_timing_checked));
  note($sformatf(
       "%0d writes accepted in %0d cycles, %0d reads in %0d cycles",
       count,
       last_write - first_write + 1,
       count,
       last_read - first_read + 1
       ));
  check(last_write - first_write + 1 == count, "writes not accepted one per cycle");
  check(last_read - first_read + 1 == count, "reads not accepted one per cycle");
  foreach (read_ids[k]) begin
    check(axi_read_data[read_ids[k]] == IdValue, "ID read in the burst");
    axi_read_data.delete(read_ids[k]);
    axi_read_resp.delete(read_ids[k]);
  end
  foreach (write_ids[k]) check(axi_resp_of[write_ids[k]] == RespOkay, "write in the burst");
  dt_expect(RegIrqEnable, 32'(count - 1) & 32'h3f, "IRQ_ENABLE after the burst");
endtask

// Reset in mid-traffic, then an access in the first cycle after it
task automatic test_reset_traffic();
  int unsigned vrfs[$];
  longint unsigned released;
  longint unsigned key_rise;
  longint unsigned axi_rise;
  bit key_seen;
  bit axi_seen;
  int unsigned read_id;
  longint unsigned keys_base;
  for (int unsigned round = 0; round < 3; round++) begin
    // Run keys and commands
    models_reset();
    load_level_shapes(1'b0);
    vrfs = '{1, 2, 3, 9};
    traffic_start(vrfs, 10, 70);
    for (int k = 0; k < 20; k++) begin
      void'(axi_post(RegCmd, command_word(OpReadVrf, 1, 0, k)));
      void'(axi_read_post(RegLookups));
    end
    wait_cycles($urandom_range(5, 60));

    // Reset with everything in flight
    note($sformatf("reset %0d with %0d keys outstanding", round, sb_queue.size()));
    source_on = 1'b0;
    apply_reset();
    released  = cycle;
    keys_base = sb_keys;
    models_reset();
    key_script.delete();

    // Offer a key and an AXI read from the first cycle after the reset
    read_id = axi_read_post(RegId);
    vrfs = '{5};
    traffic_start(vrfs, 0, 100);
    key_seen = 1'b0;
    axi_seen = 1'b0;
    while (!key_seen || !axi_seen) begin
      @(negedge clk);
      if (!key_seen && key_ready) begin
        key_seen = 1'b1;
        key_rise = cycle;
      end
      if (!axi_seen && (awready || wready || arready)) begin
        axi_seen = 1'b1;
        axi_rise = cycle;
        check(awready && wready && arready, "AXI readies do not rise together");
      end
      if (cycle > released + InitCycles) begin
        fail("readies stay low after reset");
        break;
      end
    end
    note($sformatf(
         "key ready after %0d cycles, AXI readies after %0d",
         key_rise - released,
         axi_rise - released
         ));
    check(key_rise == axi_rise, "key_ready_o and the AXI readies rise in different cycles");
    check(key_rise - released >= VrfCount, "readies rise before the VRF table can be cleared");
    while (axi_read_answered <= read_id) @(posedge clk);
    check(axi_read_data[read_id] == IdValue && axi_read_resp[read_id] == RespOkay,
          "first read after reset");

    // Check the reset values and normal operation
    dt_expect(RegEngine, 32'(1) << EngineInitDoneBit, "ENGINE after reset");
    dt_expect(RegStatus, 0, "STATUS after reset");
    dt_expect(RegFifoFree, CmdFifoDepth, "FIFO_FREE after reset");
    dt_expect(RegParityCount, 0, "PARITY_COUNT after reset");
    dt_expect(RegIrqEnable, 0, "IRQ_ENABLE after reset");
    wait_cycles(100);
    drain();
    dt_expect(RegLookups, 32'(sb_keys - keys_base), "LOOKUPS after reset");
  end
endtask
`endif
