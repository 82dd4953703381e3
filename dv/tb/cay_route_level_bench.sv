// Bucket level bench

module cay_route_level_bench #(
    parameter cay_route_pkg::cay_route_table_e Table        = cay_route_pkg::TableLevel3,
    parameter int unsigned                     Buckets      = 1024,
    parameter int unsigned                     RowWords     = 256,
    parameter int unsigned                     WordBits     = 4096,
    parameter int unsigned                     Entries      = 46,
    parameter int unsigned                     NextBuckets  = 20480,
    parameter int unsigned                     FanoutStages = 0,
    parameter int unsigned                     MuxStages    = 2,
    parameter string                           Name         = "upper"
) (
    input logic clk_i,
    input logic active_i
);
  import cay_route_pkg::*;

  localparam bit RouteLevel = (Table == TableRoute);
  localparam int unsigned Latency = level_cycles(FanoutStages, MuxStages);
  localparam int unsigned AccessOffset = LatAddress + FanoutStages;
  localparam int unsigned WriteDoneOffset = AccessOffset + 1;
  localparam int unsigned Rows = (Buckets + RowWords - 1) / RowWords;
  localparam int unsigned ParityBits = WordBits / ParityGroupBits;
  localparam int unsigned DataBits = WordBits - ParityBits;
  localparam int unsigned PivotLsb = EntryBits * Entries;
  localparam int unsigned PoolSize = 48;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned ErrorLimit = 30;
  localparam int unsigned ReadDeadline = Latency + 2;

  // A level takes its pending slot only with a marker that reaches it more
  // than AtX cycles after the load, because an older marker was admitted
  // before the load. The engine's own marker comes at the earliest 2 + AtX
  // cycles after the load.
  localparam int unsigned AtTable = (Table == TableLevel1) ? AtLevel1 :
      (Table == TableLevel2) ? AtLevel2 : (Table == TableLevel3) ? AtLevel3 : AtRoute;
  localparam int unsigned EarliestMarker = AtTable + 2;
  localparam int unsigned YoungestTaken = AtTable + 1;

  typedef logic [WordBits-1:0] word_t;
  typedef logic [SuffixWidth-1:0] window_t;

  typedef enum int {
    ExpectBubble,
    ExpectSame,
    ExpectRead
  } expect_e;

  typedef struct {
    expect_e         kind;
    cay_route_walk_t walk;
  } expect_t;

  typedef struct {
    bit                      hit;
    int                      entry;
    logic [LengthWidth-1:0]  length;
    logic [PayloadWidth-1:0] payload;
  } lookup_t;

  // Unit connections
  logic rst_ni = 1'b0;
  cay_route_walk_t walk_in;
  cay_route_walk_t walk_out;
  logic slot_load;
  cay_route_slot_t slot;
  word_t slot_data;
  logic slot_done;
  word_t read_data;

  cay_route_level #(
      .Table       (Table),
      .Buckets     (Buckets),
      .RowWords    (RowWords),
      .WordBits    (WordBits),
      .Entries     (Entries),
      .NextBuckets (NextBuckets),
      .FanoutStages(FanoutStages),
      .MuxStages   (MuxStages)
  ) u_level (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (1'b0),
      .walk_i     (walk_in),
      .walk_o     (walk_out),
      .slot_load_i(slot_load),
      .slot_i     (slot),
      .slot_data_i(slot_data),
      .slot_done_o(slot_done),
      .read_data_o(read_data)
  );

  // Bench state
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked_reads = 0;
  int unsigned checked_hits = 0;
  int unsigned checked_parity = 0;
  int unsigned checked_slots = 0;
  string phase = "reset";
  word_t memory[int unsigned];
  expect_t expected[int unsigned];
  int expected_row[int unsigned];
  int unsigned expected_word[int unsigned];
  bit expected_write[int unsigned];
  int unsigned write_done_due[$];
  int unsigned read_due[$];
  word_t read_expected[$];
  int unsigned pool[PoolSize];
  bit checking = 1'b0;
  bit pending_model = 1'b0;
  int unsigned load_cycle = 0;
  int unsigned marker_gap = EarliestMarker;
  bit trace = 1'b0;
  bit hold_slot = 1'b0;

  always @(posedge clk_i) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= ErrorLimit) $display("[%0d] %s ERROR (%s): %s", cycle, Name, phase, message);
  endtask

  // Build parity and read fields of a bucket word
  function automatic word_t with_parity(input word_t word);
    word_t result = word;
    for (int g = 0; g < ParityBits; g++) begin
      logic bit_sum = 1'b0;
      for (int b = g * ParityGroupBits; b < (g + 1) * ParityGroupBits && b < DataBits; b++) begin
        bit_sum ^= word[b];
      end
      result[DataBits+g] = bit_sum;
    end
    return result;
  endfunction

  function automatic bit parity_ok(input word_t word);
    return with_parity(word) == word;
  endfunction

  function automatic cay_route_entry_t entry_of(input word_t word, input int e);
    return word[EntryBits*e+:EntryBits];
  endfunction

  function automatic logic [LengthWidth-1:0] pivot_of(input word_t word);
    return word[PivotLsb+:LengthWidth];
  endfunction

  // Select address bits P to P+63, zero past bit 127
  function automatic window_t window_of(input logic [AddrWidth-1:0] addr, input int pivot);
    window_t window = '0;
    for (int i = 0; i < SuffixWidth; i++) begin
      if (pivot + i < AddrWidth) window[SuffixWidth-1-i] = addr[AddrWidth-1-pivot-i];
    end
    return window;
  endfunction

  function automatic logic [AddrWidth-1:0] place_window(
      input logic [AddrWidth-1:0] addr, input int pivot, input window_t window, input int count);
    logic [AddrWidth-1:0] result = addr;
    for (int i = 0; i < count && pivot + i < AddrWidth; i++) begin
      result[AddrWidth-1-pivot-i] = window[SuffixWidth-1-i];
    end
    return result;
  endfunction

  // Find the first matching entry
  function automatic lookup_t first_hit(input word_t word, input logic [AddrWidth-1:0] addr);
    lookup_t result = '{hit: 1'b0, entry: -1, length: '0, payload: '0};
    int pivot = int'(pivot_of(word));
    window_t window = window_of(addr, pivot);
    for (int e = 0; e < Entries; e++) begin
      cay_route_entry_t entry = entry_of(word, e);
      int length = int'(entry.length);
      int compared;
      bit hit;
      if (entry.length == EmptyLength) continue;
      compared = length - pivot;
      if (compared > int'(SuffixWidth)) compared = int'(SuffixWidth);
      hit = 1'b1;
      for (int i = 0; i < compared; i++) begin
        if (window[SuffixWidth-1-i] != entry.suffix[SuffixWidth-1-i]) hit = 1'b0;
      end
      if (hit) begin
        result.hit = 1'b1;
        result.entry = e;
        result.length = entry.length;
        result.payload = entry.payload;
        return result;
      end
    end
    return result;
  endfunction

  // Compute the record that leaves the level
  function automatic cay_route_walk_t level_result(input cay_route_walk_t walk, input word_t word);
    cay_route_walk_t result = walk;
    lookup_t found;
    if (!parity_ok(word)) begin
      result.done   = 1'b1;
      result.status = StatusError;
      return result;
    end
    found = first_hit(word, walk.addr);
    if (!found.hit) begin
      result.done   = 1'b1;
      result.status = StatusNoRoute;
    end else if (RouteLevel) begin
      result.done     = 1'b1;
      result.status   = StatusHit;
      result.next_hop = found.payload;
      result.length   = found.length;
    end else begin
      result.target = cay_route_table_e'(Table + 1);
      result.index  = found.payload[BucketIndexWidth-1:0];
    end
    return result;
  endfunction

  function automatic bit reads_level(input cay_route_walk_t walk);
    return walk.key && !walk.done && (walk.target == Table);
  endfunction

  function automatic string walk_text(input cay_route_walk_t walk);
    return $sformatf(
        "key %0b slot %0b tag %h addr %h done %0b status %0d target %0d index %0d hop %h len %0d",
        walk.key,
        walk.slot,
        walk.tag,
        walk.addr,
        walk.done,
        walk.status,
        walk.target,
        walk.index,
        walk.next_hop,
        walk.length
    );
  endfunction

  // Compare one record with its expectation
  function automatic bit walk_matches(input expect_t expectation, input cay_route_walk_t seen);
    cay_route_walk_t want = expectation.walk;
    case (expectation.kind)
      ExpectBubble: return !seen.key && !seen.slot;
      ExpectSame: begin
        if (!want.key && !want.slot) return !seen.key && !seen.slot;
        return seen == want;
      end
      default: begin
        if (seen.key != want.key || seen.slot != want.slot || seen.tag != want.tag ||
            seen.addr != want.addr || seen.done != want.done) begin
          return 1'b0;
        end
        if (!want.done) return seen.target == want.target && seen.index == want.index;
        if (seen.status != want.status) return 1'b0;
        if (want.status == StatusError) begin
          return seen.target == want.target && seen.index == want.index;
        end
        if (want.status == StatusHit) begin
          return seen.next_hop == want.next_hop && seen.length == want.length;
        end
        return 1'b1;
      end
    endcase
  endfunction

  // Make random fields
  function automatic logic [AddrWidth-1:0] random_addr();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic window_t random_window();
    return {$urandom, $urandom};
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int w = 0; w < WordBits / 32; w++) word[32*w+:32] = $urandom;
    return word;
  endfunction

  function automatic cay_route_walk_t random_walk();
    cay_route_walk_t walk;
    walk.key = 1'b0;
    walk.slot = 1'b0;
    walk.tag = TagWidth'($urandom);
    walk.addr = random_addr();
    walk.done = 1'b0;
    walk.status = cay_route_status_e'($urandom_range(0, 3));
    walk.target = Table;
    walk.index = BucketIndexWidth'($urandom);
    walk.next_hop = NextHopWidth'($urandom);
    walk.length = LengthWidth'($urandom);
    return walk;
  endfunction

  // Point a live key at a later level, or end its walk where no level is later
  function automatic cay_route_walk_t later_table(input cay_route_walk_t walk);
    cay_route_walk_t result = walk;
    if (Table == TableRoute || $urandom_range(0, 2) == 0) begin
      result.done   = 1'b1;
      result.target = cay_route_table_e'($urandom_range(0, TableCount - 1));
    end else begin
      result.target = cay_route_table_e'($urandom_range(Table + 1, TableRoute));
    end
    return result;
  endfunction

  function automatic cay_route_walk_t bubble();
    cay_route_walk_t walk = random_walk();
    return walk;
  endfunction

  function automatic cay_route_walk_t key_walk(input int unsigned index,
                                               input logic [AddrWidth-1:0] addr);
    cay_route_walk_t walk = random_walk();
    walk.key   = 1'b1;
    walk.addr  = addr;
    walk.index = BucketIndexWidth'(index);
    return walk;
  endfunction

  // Assemble a bucket word from a pivot and entries
  function automatic word_t make_word(input int pivot, input cay_route_entry_t entries[$]);
    word_t word = '0;
    for (int e = 0; e < Entries; e++) begin
      cay_route_entry_t entry;
      if (e < entries.size()) entry = entries[e];
      else begin
        entry.length  = EmptyLength;
        entry.suffix  = random_window();
        entry.payload = PayloadWidth'($urandom);
      end
      word[EntryBits*e+:EntryBits] = entry;
    end
    word[PivotLsb+:LengthWidth] = LengthWidth'(pivot);
    return with_parity(word);
  endfunction

  function automatic cay_route_entry_t make_entry(input int length, input window_t suffix,
                                                  input int payload);
    cay_route_entry_t entry;
    entry.length  = LengthWidth'(length);
    entry.suffix  = suffix;
    entry.payload = PayloadWidth'(payload);
    return entry;
  endfunction

  function automatic int upper_payload();
    return int'($urandom_range(0, NextBuckets - 1));
  endfunction

  // Draw a bucket in the form the host writes, with now and then an unsorted one
  function automatic word_t random_bucket();
    cay_route_entry_t entries[$];
    int pivot;
    int top;
    int count;
    int low;
    int choice = $urandom_range(0, 9);
    if (choice == 0) pivot = 0;
    else if (choice == 1) pivot = 128;
    else if (choice == 2) pivot = 64;
    else pivot = $urandom_range(0, 128);
    top   = (pivot + SuffixWidth < 128) ? pivot + SuffixWidth : 128;
    low   = RouteLevel ? 0 : pivot;
    count = $urandom_range(1, Entries);
    if ($urandom_range(0, 3) == 0) count = $urandom_range(1, 4);
    for (int e = 0; e < count; e++) begin
      int length = $urandom_range(low, top);
      if ($urandom_range(0, 5) == 0) length = top;
      entries.push_back(
          make_entry(
          length, random_window(), RouteLevel ? int'($urandom_range(0, 32'hffff)) : upper_payload()
          ));
    end
    if ($urandom_range(0, 4) != 0) entries.rsort(x) with (x.length);
    if (!RouteLevel && $urandom_range(0, 7) != 0) entries[count-1].length = LengthWidth'(pivot);
    return make_word(pivot, entries);
  endfunction

  // Draw an address that reaches a chosen entry, or misses it by one bit
  function automatic logic [AddrWidth-1:0] address_for(input word_t word);
    logic [AddrWidth-1:0] addr = random_addr();
    int pivot = int'(pivot_of(word));
    int count = 0;
    int pick;
    cay_route_entry_t entry;
    int compared;
    for (int e = 0; e < Entries; e++) if (entry_of(word, e).length != EmptyLength) count++;
    if (count == 0 || $urandom_range(0, 7) == 0) return addr;
    pick = $urandom_range(0, count - 1);
    entry = entry_of(word, pick);
    compared = int'(entry.length) - pivot;
    if (compared > int'(SuffixWidth)) compared = int'(SuffixWidth);
    if (compared <= 0) return addr;
    addr = place_window(addr, pivot, entry.suffix, compared);
    if ($urandom_range(0, 3) == 0) begin
      int flip = $urandom_range(0, compared - 1);
      if (pivot + flip < AddrWidth) addr[AddrWidth-1-pivot-flip] ^= 1'b1;
    end
    return addr;
  endfunction

  // Drive one cycle
  cay_route_walk_t drive_walk;
  logic drive_load;
  cay_route_slot_t drive_slot;
  word_t drive_data;

  task automatic tick();
    @(posedge clk_i);
    #1;
    walk_in   = drive_walk;
    slot_load = drive_load;
    slot      = drive_slot;
    slot_data = drive_data;
    if (trace) begin
      $display("[%0d] %s drive: load %0b op %0d index %0d walk %s", cycle, Name, slot_load,
               slot.op, slot.index, walk_text(walk_in));
    end
  endtask

  // Account for one record entering in this cycle
  cay_route_slot_t loaded_slot;
  word_t loaded_data;

  function automatic void expect_record(input cay_route_walk_t walk);
    int unsigned due = cycle + Latency;
    int unsigned access = cycle + AccessOffset;
    expect_t expectation;
    expectation.walk = walk;
    if (!walk.key && !walk.slot) expectation.kind = ExpectBubble;
    else if (reads_level(walk)) begin
      int unsigned index = int'(walk.index);
      if (!memory.exists(index)) begin
        $display("[%0d] %s bench bug: key to unwritten bucket %0d", cycle, Name, index);
        $fatal(1);
      end
      expectation.kind = ExpectRead;
      expectation.walk = level_result(walk, memory[index]);
      expected_row[access] = int'(index / RowWords);
      expected_word[access] = index % RowWords;
      expected_write[access] = 1'b0;
    end else expectation.kind = ExpectSame;

    // Take the access of a pending slot at the marker
    if (walk.slot && pending_model && (cycle - load_cycle >= YoungestTaken)) begin
      int unsigned index = int'(loaded_slot.index);
      pending_model = 1'b0;
      expected_row[access] = int'(index / RowWords);
      expected_word[access] = index % RowWords;
      expected_write[access] = (loaded_slot.op == SlotWrite);
      if (loaded_slot.op == SlotWrite) begin
        memory[index] = loaded_data;
        write_done_due.push_back(cycle + WriteDoneOffset);
      end else begin
        read_due.push_back(cycle + AccessOffset);
        read_expected.push_back(memory[index]);
      end
    end
    expected[due] = expectation;
  endfunction

  task automatic drive(input cay_route_walk_t walk, input bit load = 1'b0,
                       input cay_route_slot_t new_slot = '0, input word_t data = '0);
    drive_walk = walk;
    drive_load = load;
    // Change the slot inputs outside the load cycle, because the unit must use
    // its own register, unless the run holds them as an engine would
    if (load) begin
      drive_slot = new_slot;
      drive_data = data;
    end else if (!hold_slot) begin
      drive_slot = cay_route_slot_t'({$urandom, $urandom});
      drive_data = random_word();
    end
    tick();
    if (load) begin
      load_cycle    = cycle;
      loaded_slot   = new_slot;
      loaded_data   = data;
      pending_model = (new_slot.op == SlotWrite) || (new_slot.op == SlotRead);
    end
    if (checking) expect_record(walk);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) drive(bubble());
  endtask

  // Run a slot command: load, marker after a gap, then wait for its done
  task automatic slot_command(input cay_route_slot_op_e op, input int unsigned index,
                              input word_t data);
    cay_route_slot_t command;
    cay_route_walk_t marker = random_walk();
    command.op = op;
    command.index = BucketIndexWidth'(index);
    drive(bubble(), 1'b1, command, data);
    idle(marker_gap - 1);
    marker.slot = 1'b1;
    drive(marker);
    idle(Latency + 2);
  endtask

  // Send a marker admitted before the load, then the youngest one that takes the slot
  task automatic slot_behind_older_marker(input int unsigned index, input word_t data);
    cay_route_slot_t command;
    cay_route_walk_t marker = random_walk();
    command.op = SlotWrite;
    command.index = BucketIndexWidth'(index);
    marker.slot = 1'b1;
    drive(bubble(), 1'b1, command, data);
    idle(AtTable - 2);
    key_at(index, address_for(memory[index]));
    drive(marker);
    drive(marker);
    key_at(index, address_for(memory[index]));
    idle(Latency + 2);
  endtask

  task automatic write_bucket(input int unsigned index, input word_t word);
    slot_command(SlotWrite, index, word);
  endtask

  task automatic read_bucket(input int unsigned index);
    slot_command(SlotRead, index, random_word());
  endtask

  // Check outputs in the middle of each cycle
  always @(negedge clk_i) begin
    if (active_i === 1'b1 && checking) begin
      if (expected.exists(cycle)) begin
        if (!walk_matches(expected[cycle], walk_out)) begin
          fail($sformatf(
               "walk_o\n      expected %s\n      seen     %s",
               walk_text(
                   expected[cycle].walk
               ),
               walk_text(
                   walk_out
               )
               ));
        end else if (expected[cycle].kind == ExpectRead) begin
          checked_reads++;
          if (!walk_out.done || walk_out.status == StatusHit) checked_hits++;
          if (walk_out.status == StatusError && walk_out.done) checked_parity++;
        end
        expected.delete(cycle);
      end else if (walk_out.key || walk_out.slot) begin
        fail($sformatf("unexpected record on walk_o: %s", walk_text(walk_out)));
      end

      // Check slot done and read data
      if (slot_done) begin
        if (write_done_due.size() != 0 && write_done_due[0] == cycle) begin
          void'(write_done_due.pop_front());
          checked_slots++;
        end else if (read_due.size() != 0 && cycle > read_due[0]) begin
          void'(read_due.pop_front());
          if (read_data !== read_expected[0]) begin
            fail($sformatf("read data differs in bits %h", read_data ^ read_expected[0]));
          end
          void'(read_expected.pop_front());
          checked_slots++;
        end else fail("slot_done_o without a slot access due");
      end
      if (write_done_due.size() != 0 && write_done_due[0] <= cycle) begin
        fail("no slot_done_o in the cycle after a write access");
        void'(write_done_due.pop_front());
      end
      if (read_due.size() != 0 && cycle > read_due[0] + ReadDeadline) begin
        fail("no slot_done_o for a read");
        void'(read_due.pop_front());
        void'(read_expected.pop_front());
      end
    end
  end

  // Check the row enables
  logic [Rows-1:0] row_ce;
  logic [Rows-1:0] row_we;
  logic [Rows-1:0][$clog2(RowWords)-1:0] row_addr;

  // The row SRAMs are reached through the level's hierarchy, so this block and
  // the parity flip below follow its instance names
  for (genvar r = 0; r < Rows; r++) begin : gen_row_probe
    assign row_ce[r]   = u_level.gen_row[r].u_sram.ce_i;
    assign row_we[r]   = u_level.gen_row[r].u_sram.we_i;
    assign row_addr[r] = u_level.gen_row[r].u_sram.addr_i;
  end

  always @(negedge clk_i) begin
    if (trace && (row_ce != '0 || slot_done)) begin
      $display("[%0d] %s seen: row enables %h writes %h done %0b", cycle, Name, row_ce, row_we,
               slot_done);
    end
    if (active_i === 1'b1 && checking) begin
      if (expected_row.exists(cycle)) begin
        automatic int row = expected_row[cycle];
        automatic logic [Rows-1:0] want = '0;
        want[row] = 1'b1;
        if (row_ce !== want) begin
          fail($sformatf("row enables %h, expected only row %0d", row_ce, row));
        end else if (row_addr[row] !== expected_word[cycle][$clog2(RowWords)-1:0]) begin
          fail($sformatf(
               "row %0d address %0d, expected %0d", row, row_addr[row], expected_word[cycle]));
        end
        if ((row_we & want) !== (expected_write[cycle] ? want : '0)) begin
          fail($sformatf("row write enables %h, write expected %0b", row_we, expected_write[cycle]
               ));
        end
        expected_row.delete(cycle);
        expected_word.delete(cycle);
        expected_write.delete(cycle);
      end else if (row_ce !== '0) begin
        fail($sformatf("row enables %h (writes %h) with no access due", row_ce, row_we));
      end
    end
  end

  // Flip one stored bit in the flop model of a row, which holds each word XOR
  // an address pattern, so a flip of mem_q flips exactly that stored bit
  int flip_row = -1;
  int unsigned flip_word;
  int unsigned flip_bit;
  event flip_event;

  for (genvar r = 0; r < Rows; r++) begin : gen_row_flip
    always @(flip_event) begin
      if (flip_row == r) begin
        u_level.gen_row[r].u_sram.u_array.gen_flops.mem_q[flip_word][flip_bit] ^= 1'b1;
      end
    end
  end

  task automatic flip_stored_bit(input int unsigned index, input int unsigned position);
    flip_row  = int'(index / RowWords);
    flip_word = index % RowWords;
    flip_bit  = position;
    ->flip_event;
    #1;
    memory[index][position] ^= 1'b1;
  endtask

  // Directed cases
  typedef struct {
    int unsigned index;
    word_t       word;
  } bucket_t;

  function automatic int unsigned spread_index(input int k);
    case (k)
      0: return 0;
      1: return Buckets - 1;
      2: return RowWords - 1;
      3: return RowWords % Buckets;
      default: return (k * 7919 + 13) % Buckets;
    endcase
  endfunction

  task automatic key_at(input int unsigned index, input logic [AddrWidth-1:0] addr);
    drive(key_walk(index, addr));
  endtask

  task automatic directed_cases();
    word_t word;
    cay_route_entry_t entries[$];
    window_t suffix = 64'hdead_beef_0123_4567;
    int unsigned index = spread_index(0);
    logic [AddrWidth-1:0] base = 128'h2001_0db8_0000_0001_0000_0000_0000_0000;

    // Pivot 48 with an entry at P+64, a mid entry and the default
    phase   = "directed pivot 48";
    entries = {};
    entries.push_back(make_entry(48 + 64, suffix, 11));
    entries.push_back(make_entry(56, 64'hab00_0000_0000_0000, 12));
    entries.push_back(make_entry(48, '0, 13));
    if (RouteLevel) entries.push_back(make_entry(32, '0, 14));
    word = make_word(48, entries);
    write_bucket(index, word);
    key_at(index, place_window(base, 48, suffix, 64));
    key_at(index, place_window(base, 48, suffix ^ 64'h1, 64));
    key_at(index, place_window(base, 48, 64'hab12_3456_0000_0000, 64));
    key_at(index, place_window(base, 48, 64'haa12_3456_0000_0000, 64));
    idle(Latency);

    // Pivot 0, entries of lengths 64, 1 and 0
    phase   = "directed pivot 0";
    index   = spread_index(1);
    entries = {};
    entries.push_back(make_entry(64, 64'h2001_0db8_0000_0001, 21));
    entries.push_back(make_entry(1, 64'h8000_0000_0000_0000, 22));
    entries.push_back(make_entry(0, '0, 23));
    word = make_word(0, entries);
    write_bucket(index, word);
    key_at(index, base);
    key_at(index, base ^ 128'h1_0000_0000_0000_0000);
    key_at(index, 128'h8000_0000_0000_0000_0000_0000_0000_0000);
    key_at(index, 128'h7fff_ffff_ffff_ffff_ffff_ffff_ffff_ffff);
    idle(Latency);

    // Pivot 128: only L = 128 or shorter, window all zero
    phase   = "directed pivot 128";
    index   = spread_index(2);
    entries = {};
    entries.push_back(make_entry(EmptyLength, '0, 30));
    entries.push_back(make_entry(128, random_window(), 31));
    if (RouteLevel) entries.push_back(make_entry(100, random_window(), 32));
    word = make_word(128, entries);
    write_bucket(index, word);
    key_at(index, random_addr());
    key_at(index, '1);
    idle(Latency);

    // First match wins even when a later entry is longer
    phase   = "directed first match";
    index   = spread_index(3);
    entries = {};
    entries.push_back(make_entry(EmptyLength, '0, 40));
    entries.push_back(make_entry(40, 64'h1200_0000_0000_0000, 41));
    entries.push_back(make_entry(60, 64'h1234_5000_0000_0000, 42));
    entries.push_back(make_entry(32, '0, 43));
    word = make_word(32, entries);
    write_bucket(index, word);
    key_at(index, place_window(base, 32, 64'h1234_5000_0000_0000, 64));
    key_at(index, place_window(base, 32, 64'h1300_0000_0000_0000, 64));
    idle(Latency);

    // No entry matches, all entries empty, and L below P at either level
    phase   = "directed no match";
    index   = spread_index(4);
    entries = {};
    entries.push_back(make_entry(80, 64'hffff_0000_0000_0000, 50));
    entries.push_back(make_entry(72, 64'hff00_0000_0000_0000, 51));
    word = make_word(64, entries);
    write_bucket(index, word);
    key_at(index, place_window(base, 64, 64'h0, 64));
    key_at(index, place_window(base, 64, 64'hff00_0000_0000_0000, 64));
    idle(Latency);
    index = spread_index(5);
    entries = {};
    word = make_word(20, entries);
    write_bucket(index, word);
    key_at(index, random_addr());
    idle(Latency);
    index   = spread_index(6);
    entries = {};
    entries.push_back(make_entry(10, 64'hffff_ffff_ffff_ffff, 60));
    entries.push_back(make_entry(16, 64'hffff_ffff_ffff_ffff, 61));
    word = make_word(20, entries);
    write_bucket(index, word);
    key_at(index, random_addr());
    idle(Latency);

    // Lengths past 128 are treated by the formula with at most 64 bits compared
    phase   = "directed corrupt length";
    index   = spread_index(7);
    entries = {};
    entries.push_back(make_entry(200, 64'h0000_0000_0000_0001, 70));
    entries.push_back(make_entry(254, 64'h0, 71));
    word = make_word(100, entries);
    write_bucket(index, word);
    key_at(index, 128'h0);
    key_at(index, '1);
    idle(Latency);

    // Read back every directed bucket
    phase = "directed read back";
    for (int k = 0; k < 8; k++) read_bucket(spread_index(k));

    // Markers older than the load pass by
    phase = "directed older marker";
    slot_behind_older_marker(spread_index(1), random_bucket());
    read_bucket(spread_index(1));

    // Records that do not read this level pass unchanged
    phase = "directed pass-through";
    for (int k = 0; k < 40; k++) begin
      cay_route_walk_t walk = key_walk(spread_index(k % 8), random_addr());
      case (k % 5)
        0: walk.done = 1'b1;
        1: walk = later_table(walk);
        2: begin
          walk.key  = 1'b0;
          walk.slot = 1'b1;
        end
        3: walk.key = 1'b0;
        default: ;
      endcase
      drive(walk);
    end
    idle(Latency);

    // Parity written wrong through the slot, then flipped through the hierarchy
    phase   = "directed parity";

    // Corrupt the payload of the matching entry past the next level's buckets
    index   = spread_index(5);
    entries = {};
    entries.push_back(make_entry(0, '0, RouteLevel ? 16'h1234 : NextBuckets - 1));
    word = make_word(0, entries);
    write_bucket(index, word);
    flip_stored_bit(index, 13);
    key_at(index, random_addr());
    idle(Latency);
    flip_stored_bit(index, 13);
    key_at(index, random_addr());
    idle(Latency);

    index = spread_index(0);
    word  = memory[index];
    word[DataBits] ^= 1'b1;
    write_bucket(index, word);
    key_at(index, random_addr());
    idle(Latency);
    read_bucket(index);
    word[DataBits] ^= 1'b1;
    write_bucket(index, word);
    key_at(index, random_addr());
    idle(Latency);
    for (int k = 0; k < 6; k++) begin
      int unsigned position;
      case (k)
        0: position = 0;
        1: position = PivotLsb;
        2: position = DataBits - 1;
        3: position = DataBits + ParityBits - 1;
        4: position = DataBits;
        default: position = $urandom_range(0, WordBits - 1);
      endcase
      index = spread_index(k % 4);
      flip_stored_bit(index, position);
      key_at(index, address_for(memory[index]));
      key_at(index, address_for(memory[index]));
      idle(Latency);
      read_bucket(index);
      flip_stored_bit(index, position);
      key_at(index, address_for(memory[index]));
      idle(Latency);
    end
  endtask

  // Check that the marker after a reset finds no pending slot
  task automatic reset_with_pending();
    cay_route_slot_t command;
    cay_route_walk_t marker = random_walk();
    phase = "reset with a slot pending";
    command.op = SlotWrite;
    command.index = BucketIndexWidth'(pool[0]);
    drive(bubble(), 1'b1, command, random_bucket());
    checking   = 1'b0;
    drive_walk = bubble();
    drive_load = 1'b0;
    @(negedge clk_i);
    rst_ni = 1'b0;
    slot_load = 1'b0;
    walk_in = drive_walk;
    expected.delete();
    expected_row.delete();
    expected_word.delete();
    expected_write.delete();
    pending_model = 1'b0;
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    checking = 1'b1;
    marker.slot = 1'b1;
    drive(marker);
    idle(Latency + 4);
    key_at(pool[0], address_for(memory[pool[0]]));
    idle(Latency);
  endtask

  // Random records every cycle, slot commands as fast as the engine issues them
  typedef enum int {
    SlotIdle,
    SlotLoaded,
    SlotWaiting
  } slot_state_e;

  task automatic random_traffic(input int unsigned cycles);
    slot_state_e state = SlotIdle;
    int unsigned gap = 0;
    int unsigned hold = 0;
    int unsigned focus = pool[0];
    int unsigned writes = 0;
    int unsigned reads = 0;
    phase = "random";
    for (int unsigned n = 0; n < cycles; n++) begin
      cay_route_walk_t walk = bubble();
      bit load = 1'b0;
      cay_route_slot_t command = '0;
      word_t data = '0;
      int choice = $urandom_range(0, 99);
      int unsigned target_index = ($urandom_range(
          0, 1
      ) == 0) ? focus : pool[$urandom_range(
          0, PoolSize-1
      )];

      // Records
      if (choice < 60) walk = key_walk(target_index, address_for(memory[target_index]));
      else if (choice < 68) begin
        walk = key_walk(target_index, random_addr());
        walk.done = 1'b1;
      end else if (choice < 76) begin
        walk = key_walk(target_index, random_addr());
        walk = later_table(walk);
      end

      // Slot commands
      case (state)
        SlotIdle: begin
          if (hold > 0) hold--;
          else if ($urandom_range(0, 3) == 0) begin
            load = 1'b1;
            focus = pool[$urandom_range(0, PoolSize-1)];
            command.index = BucketIndexWidth'(focus);
            if ($urandom_range(0, 2) != 0) begin
              command.op = SlotWrite;
              data = random_bucket();
              writes++;
            end else begin
              command.op = SlotRead;
              data = random_word();
              reads++;
            end
            state = SlotLoaded;
            gap = ($urandom_range(0, 3) == 0) ? YoungestTaken : ($urandom_range(0, 1) == 0) ?
                marker_gap : $urandom_range(marker_gap, marker_gap + 12);
          end
        end
        SlotLoaded: begin
          if (gap > 1) begin
            gap--;

            // Send an older marker now and then, which must pass by
            if (cycle + 1 - load_cycle <= AtTable && $urandom_range(0, 15) == 0) begin
              walk = bubble();
              walk.slot = 1'b1;
            end
          end else begin
            walk = bubble();
            walk.slot = 1'b1;
            walk.tag = TagWidth'($urandom);
            state = SlotWaiting;
          end
        end
        default: begin
          if (write_done_due.size() == 0 && read_due.size() == 0) begin
            state = SlotIdle;
            hold  = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, 20);
          end
        end
      endcase

      // Send a marker that finds no slot pending now and then
      if (state == SlotIdle && !load && choice >= 76 && choice < 80) walk.slot = 1'b1;
      drive(walk, load, command, data);
    end
    idle(ReadDeadline);

    // Let the last records leave without adding more
    repeat (Latency + 1) @(posedge clk_i);
    $display("%s random traffic: %0d cycles, %0d bucket writes, %0d reads", Name, cycles, writes,
             reads);
  endtask

  // Run the bench
  initial begin
    drive_walk = '0;
    drive_load = 1'b0;
    drive_slot = '0;
    drive_data = '0;
    walk_in = '0;
    slot_load = 1'b0;
    slot = '0;
    slot_data = '0;
    wait (active_i === 1'b1);
    void'($value$plusargs("MARKER_GAP=%d", marker_gap));
    trace = $test$plusargs("TRACE");
    hold_slot = $test$plusargs("HOLD_SLOT");
    $display("%s level: table %0d, %0d buckets, %0d rows, %0d-bit words, latency %0d", Name, Table,
             Buckets, Rows, WordBits, Latency);
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    checking = 1'b1;

    phase = "after reset";
    idle(Latency + 2);

    directed_cases();
    $display("%s directed cases done: %0d reads checked, %0d errors", Name, checked_reads, errors);

    // Fill the pool with buckets spread over every row
    phase = "pool fill";
    for (int k = 0; k < PoolSize; k++) begin
      pool[k] = spread_index(k);
      write_bucket(pool[k], random_bucket());
    end

    reset_with_pending();
    random_traffic(RandomCycles);
    $display("%s done: %0d reads, %0d matches, %0d parity errors, %0d slots checked", Name,
             checked_reads, checked_hits, checked_parity, checked_slots);
    if (expected.size() != 0) fail($sformatf("%0d records never checked", expected.size()));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
