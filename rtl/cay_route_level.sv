// Route bucket level

`include "cay_assert.svh"

module cay_route_level
  import cay_route_pkg::*;
#(
    parameter cay_route_table_e Table        = TableLevel1,
    parameter int unsigned      Buckets      = Level1Buckets,
    parameter int unsigned      RowWords     = Level1RowWords,
    parameter int unsigned      WordBits     = UpperWordBits,
    parameter int unsigned      Entries      = UpperEntries,
    parameter int unsigned      NextBuckets  = Level2Buckets,
    parameter int unsigned      FanoutStages = Level1FanoutStages,
    parameter int unsigned      MuxStages    = Level1MuxStages
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Walk records
    input  cay_route_walk_t walk_i,
    output cay_route_walk_t walk_o,

    // Slot access
    input  logic                           slot_load_i,
    input  cay_route_slot_t                slot_i,
    input  logic            [WordBits-1:0] slot_data_i,
    output logic                           slot_done_o,
    output logic            [WordBits-1:0] read_data_o
);

  // Smallest radix of a tree that spans the rows in the given stages
  function automatic int unsigned tree_radix(input int unsigned rows, input int unsigned stages);
    int unsigned radix;
    radix = 1;
    while ((stages > 0) && (radix ** stages < rows)) begin
      radix++;
    end
    return radix;
  endfunction

  // Nodes of a tree level that spans the rows in a number of stages
  function automatic int unsigned tree_nodes(input int unsigned rows, input int unsigned radix,
                                             input int unsigned stages);
    return (rows + radix ** stages - 1) / (radix ** stages);
  endfunction

  // Offset of this level's input record from the accept cycle
  function automatic int unsigned walk_offset(input cay_route_table_e table_id);
    case (table_id)
      TableLevel1: return AtLevel1;
      TableLevel2: return AtLevel2;
      TableLevel3: return AtLevel3;
      default: return AtRoute;
    endcase
  endfunction

  // LevelLatency that the package budgets for this level
  function automatic int unsigned table_latency(input cay_route_table_e table_id);
    case (table_id)
      TableLevel1: return LatLevel1;
      TableLevel2: return LatLevel2;
      TableLevel3: return LatLevel3;
      default: return LatRoute;
    endcase
  endfunction

  localparam int unsigned Rows = Buckets / RowWords;
  localparam int unsigned WordAddrWidth = $clog2(RowWords);
  localparam int unsigned RowIndexWidth = BucketIndexWidth - WordAddrWidth;
  localparam int unsigned Radix = tree_radix(Rows, MuxStages);
  localparam int unsigned FanRadix = tree_radix(Rows, FanoutStages);
  localparam int unsigned LevelLatency = level_cycles(FanoutStages, MuxStages);
  localparam int unsigned RecordDepth = LatAddress + FanoutStages + LatMacro + MuxStages;
  localparam bit RouteLevel = (Table == TableRoute);
  localparam cay_route_table_e NextTable = RouteLevel ? TableRoute : cay_route_table_e'(Table + 3'd1);
  localparam int unsigned LeafWidth = $clog2(Entries);
  localparam int unsigned Leaves = 1 << LeafWidth;

  // A marker admitted after the slot load reaches this level no earlier
  // than this many cycles after the load. Older markers still in flight
  // belong to an earlier command and must not take the new slot.
  localparam int unsigned ArmCycles = walk_offset(Table);

  // Slot register
  cay_route_slot_t                                           slot_q;
  logic            [        WordBits-1:0]                    slot_data_q;
  logic                                                      slot_pending;
  logic                                                      slot_take;

  // Address stage
  logic                                                      key_read;
  logic                                                      access;
  logic            [BucketIndexWidth-1:0]                    access_index;
  logic            [   RowIndexWidth-1:0]                    access_row;
  logic            [   WordAddrWidth-1:0]                    access_word;
  logic                                                      access_slot_write;
  logic            [            Rows-1:0]                    row_enable;
  logic                                                      slot_write_q;
  logic                                                      slot_read_q;

  // Macro access
  logic            [            Rows-1:0]                    macro_row;
  logic            [            Rows-1:0]                    macro_write;
  logic            [            Rows-1:0][WordAddrWidth-1:0] macro_word;
  logic                                                      access_write;
  logic                                                      access_slot_read;
  logic            [            Rows-1:0][     WordBits-1:0] row_data;
  logic            [            Rows-1:0]                    read_row_q;
  logic                                                      write_done_q;
  logic                                                      read_done;

  // Compare stage
  logic            [        WordBits-1:0]                    word;
  logic                                                      word_valid;
  cay_route_walk_t                                           record;
  logic                                                      compare_read;
  logic            [         Entries-1:0]                    match;
  logic                                                      parity_error;
  logic                                                      compare_clk;
  cay_route_walk_t                                           record_q;
  logic                                                      select_read_q;
  logic            [         Entries-1:0]                    match_q;
  logic                                                      parity_error_q;
  logic            [         Entries-1:0][  LengthWidth-1:0] length_q;
  logic            [         Entries-1:0][ PayloadWidth-1:0] payload_q;

  // Select stage
  logic                                                      found;
  logic            [     LengthWidth-1:0]                    found_length;
  logic            [    PayloadWidth-1:0]                    found_payload;
  cay_route_walk_t                                           walk_d;

  // Hold the slot until a marker admitted after the load takes it
  cay_route_slot_reg #(
      .DataBits (WordBits),
      .Words    (Buckets),
      .MarkerAge(ArmCycles),
      .ResetData(1'b0)
  ) u_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .load_i   (slot_load_i),
      .slot_i   (slot_i),
      .data_i   (slot_data_i),
      .marker_i (walk_i.slot),
      .take_o   (slot_take),
      .slot_o   (slot_q),
      .data_o   (slot_data_q),
      .pending_o(slot_pending)
  );

  // Address the bucket of a key that reads this level, or the slot's
  assign key_read = walk_i.key && !walk_i.done && (walk_i.target == Table);
  assign access = key_read || slot_take;
  assign access_index = slot_take ? slot_q.index : walk_i.index;
  assign access_row = access_index[BucketIndexWidth-1:WordAddrWidth];
  assign access_word = access_index[WordAddrWidth-1:0];
  assign access_slot_write = slot_take && (slot_q.op == SlotWrite);

  for (genvar r = 0; r < Rows; r++) begin : gen_row_enable
    assign row_enable[r] = access && (access_row == RowIndexWidth'(r));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_write_q <= 1'b0;
      slot_read_q  <= 1'b0;
    end else begin
      slot_write_q <= access_slot_write;
      slot_read_q  <= slot_take && (slot_q.op == SlotRead);
    end
  end

  // Fan the address out through a register tree, from the address register
  // in stage 0 to one copy per row in the last stage, where the row enable is
  // the chip enable. Each word and write copy loads only when one of its rows
  // is accessed. This keeps the pins of other rows quiet, and it makes the
  // copies differ, because synthesis merges equal copies back into one flop of
  // high fan-out even when they are marked keep.
  for (genvar s = 0; s <= FanoutStages; s++) begin : gen_fan
    localparam int unsigned Copies = tree_nodes(Rows, FanRadix, FanoutStages - s);
    localparam int unsigned Span = FanRadix ** (FanoutStages - s);

    logic [  Rows-1:0]                    rows_in;
    logic [  Rows-1:0]                    rows_q;
    logic [Copies-1:0][WordAddrWidth-1:0] word_q;
    logic [Copies-1:0]                    write_q;

    if (s == 0) begin : gen_from_access
      assign rows_in = row_enable;
    end else begin : gen_from_stage
      assign rows_in = gen_fan[s-1].rows_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rows_q <= '0;
      end else begin
        rows_q <= rows_in;
      end
    end

    for (genvar c = 0; c < Copies; c++) begin : gen_copy
      localparam int unsigned First = c * Span;
      localparam int unsigned Count = (First + Span <= Rows) ? Span : Rows - First;

      logic                     load;
      logic [WordAddrWidth-1:0] word_in;
      logic                     write_in;
      logic [WordAddrWidth-1:0] copy_word_q;
      logic                     copy_write_q;

      assign load = |rows_in[First+:Count];

      if (s == 0) begin : gen_from_access
        assign word_in  = access_word;
        assign write_in = access_slot_write;
      end else begin : gen_from_parent
        assign word_in  = gen_fan[s-1].word_q[c/FanRadix];
        assign write_in = gen_fan[s-1].write_q[c/FanRadix];
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          copy_word_q  <= '0;
          copy_write_q <= 1'b0;
        end else if (load) begin
          copy_word_q  <= word_in;
          copy_write_q <= write_in;
        end
      end

      assign word_q[c]  = copy_word_q;
      assign write_q[c] = copy_write_q;
    end
  end

  assign macro_row   = gen_fan[FanoutStages].rows_q;
  assign macro_write = gen_fan[FanoutStages].write_q;
  assign macro_word  = gen_fan[FanoutStages].word_q;

  // Carry the slot flags to the access point
  cay_delay_line #(
      .Width(2),
      .Depth(FanoutStages)
  ) u_slot_flags (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({slot_write_q, slot_read_q}),
      .data_o({access_write, access_slot_read})
  );

  // Bucket memory, one row of macros per RowWords buckets
  for (genvar r = 0; r < Rows; r++) begin : gen_row
    cay_sram_sp #(
        .Words(RowWords),
        .Width(WordBits)
    ) u_sram (
        .clk_i  (clk_i),
        .ce_i   (macro_row[r]),
        .we_i   (macro_write[r]),
        .addr_i (macro_word[r]),
        .wdata_i(slot_data_q),
        .rdata_o(row_data[r])
    );
  end

  // Remember the rows read, because a row not read holds stale or undefined data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_done_q <= 1'b0;
    end else begin
      write_done_q <= access_write;
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : gen_read_row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q[r] <= 1'b0;
      end else begin
        read_row_q[r] <= macro_row[r] && !macro_write[r];
      end
    end
  end

  // Reduce the rows by Radix in every mux stage, loading only the word read
  for (genvar s = 0; s < MuxStages; s++) begin : gen_mux
    localparam int unsigned Inputs = tree_nodes(Rows, Radix, s);
    localparam int unsigned Outputs = tree_nodes(Rows, Radix, s + 1);

    logic [ Inputs-1:0]               select;
    logic [ Inputs-1:0][WordBits-1:0] data;
    logic [Outputs-1:0]               select_q;
    logic [Outputs-1:0][WordBits-1:0] data_q;

    if (s == 0) begin : gen_from_rows
      assign select = read_row_q;
      assign data   = row_data;
    end else begin : gen_from_stage
      assign select = gen_mux[s-1].select_q;
      assign data   = gen_mux[s-1].data_q;
    end

    for (genvar o = 0; o < Outputs; o++) begin : gen_node
      localparam int unsigned First = o * Radix;
      localparam int unsigned Count = (First + Radix <= Inputs) ? Radix : Inputs - First;

      logic                node_clk;
      logic                enable;
      logic [WordBits-1:0] muxed;
      logic [WordBits-1:0] node_word_q;

      assign enable = |select[First+:Count];

      if (Count == 1) begin : gen_pass
        assign muxed = data[First];
      end else begin : gen_select
        always_comb begin
          muxed = '0;
          for (int unsigned i = 0; i < Count; i++) begin
            muxed = muxed | (data[First+i] & {WordBits{select[First+i]}});
          end
        end
      end

      cay_clock_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (enable),
          .test_en_i(test_en_i),
          .clk_o    (node_clk)
      );

      always_ff @(posedge node_clk) begin
        node_word_q <= muxed;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          select_q[o] <= 1'b0;
        end else begin
          select_q[o] <= enable;
        end
      end

      assign data_q[o] = node_word_q;
    end
  end

  assign word       = gen_mux[MuxStages-1].data_q[0];
  assign word_valid = gen_mux[MuxStages-1].select_q[0];

  // Return a slot read as it leaves the row mux
  cay_delay_line #(
      .Width(1),
      .Depth(LatMacro + MuxStages)
  ) u_read_done (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(access_slot_read),
      .data_o(read_done)
  );

  assign slot_done_o = write_done_q || read_done;
  assign read_data_o = word;

  // Delay the record to the compare stage
  cay_delay_line #(
      .Width($bits(cay_route_walk_t)),
      .Depth(RecordDepth)
  ) u_record (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(walk_i),
      .data_o(record)
  );

  assign compare_read = record.key && !record.done && (record.target == Table);

  // Compare the key with every entry and check parity
  cay_route_match #(
      .WordBits(WordBits),
      .Entries (Entries)
  ) u_match (
      .word_i        (word),
      .addr_i        (record.addr),
      .match_o       (match),
      .parity_error_o(parity_error)
  );

  cay_clock_gate u_compare_gate (
      .clk_i    (clk_i),
      .en_i     (compare_read),
      .test_en_i(test_en_i),
      .clk_o    (compare_clk)
  );

  always_ff @(posedge compare_clk) begin
    match_q        <= match;
    parity_error_q <= parity_error;
    for (int unsigned e = 0; e < Entries; e++) begin
      length_q[e]  <= word[EntryBits*e+PayloadWidth+SuffixWidth+:LengthWidth];
      payload_q[e] <= word[EntryBits*e+:PayloadWidth];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q      <= '0;
      select_read_q <= 1'b0;
    end else begin
      record_q      <= record;
      select_read_q <= compare_read;
    end
  end

  // Take the first matching entry, reducing pairs with the lower one winning
  for (genvar l = 0; l <= LeafWidth; l++) begin : gen_first
    localparam int unsigned Nodes = Leaves >> l;

    logic [Nodes-1:0]                   any;
    logic [Nodes-1:0][ LengthWidth-1:0] length;
    logic [Nodes-1:0][PayloadWidth-1:0] payload;

    if (l == 0) begin : gen_leaf
      for (genvar n = 0; n < Nodes; n++) begin : gen_entry
        if (n < Entries) begin : gen_present
          assign any[n]     = match_q[n];
          assign length[n]  = length_q[n];
          assign payload[n] = payload_q[n];
        end else begin : gen_absent
          assign any[n]     = 1'b0;
          assign length[n]  = '0;
          assign payload[n] = '0;
        end
      end
    end else begin : gen_node
      for (genvar n = 0; n < Nodes; n++) begin : gen_pair
        logic low;

        assign low        = gen_first[l-1].any[2*n];
        assign any[n]     = low || gen_first[l-1].any[2*n+1];
        assign length[n]  = low ? gen_first[l-1].length[2*n] : gen_first[l-1].length[2*n+1];
        assign payload[n] = low ? gen_first[l-1].payload[2*n] : gen_first[l-1].payload[2*n+1];
      end
    end
  end

  assign found         = gen_first[LeafWidth].any[0];
  assign found_length  = gen_first[LeafWidth].length[0];
  assign found_payload = gen_first[LeafWidth].payload[0];

  // End the walk on a parity error or a miss, else follow the entry
  always_comb begin
    walk_d = record_q;
    if (select_read_q) begin
      if (parity_error_q) begin
        walk_d.done   = 1'b1;
        walk_d.status = StatusError;
      end else if (!found) begin
        walk_d.done   = 1'b1;
        walk_d.status = StatusNoRoute;
      end else if (RouteLevel) begin
        walk_d.done     = 1'b1;
        walk_d.status   = StatusHit;
        walk_d.next_hop = found_payload;
        walk_d.length   = found_length;
      end else begin
        walk_d.target = NextTable;
        walk_d.index  = found_payload[BucketIndexWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_o <= '0;
    end else begin
      walk_o <= walk_d;
    end
  end

  // An upper level uses only the index bits of a payload
  logic unused_payload;
  assign unused_payload = ^found_payload;

  // Check the build
  `CAY_ASSERT_INIT(LatencyBudget_A, LevelLatency == table_latency(Table))
  `CAY_ASSERT_INIT(RecordDepth_A, RecordDepth + LatCompare + LatSelect == LevelLatency)
  `CAY_ASSERT_INIT(
      RowsValid_A,
      (Rows >= 1) && (Rows * RowWords == Buckets) && (RowWords == (1 << WordAddrWidth)))
  `CAY_ASSERT_INIT(IndexFits_A,
                   (Buckets <= (1 << BucketIndexWidth)) && (NextBuckets <= (1 << BucketIndexWidth)))
  `CAY_ASSERT_INIT(MuxReduces_A, (MuxStages >= 1) && (tree_nodes(Rows, Radix, MuxStages) == 1))
  `CAY_ASSERT_INIT(FanoutReaches_A, tree_nodes(Rows, FanRadix, FanoutStages) == 1)
  `CAY_ASSERT_INIT(WordFits_A,
                   EntryBits * Entries + LengthWidth <= WordBits - WordBits / ParityGroupBits)

  // Check the records
  `CAY_ASSERT(KeyOrSlot_A, !(walk_i.key && walk_i.slot))
  `CAY_ASSERT(TargetKnown_A, walk_i.key && !walk_i.done |-> walk_i.target != TableVrf)
  if (Table != TableLevel1) begin : gen_target_check
    `CAY_ASSERT(TargetAhead_A, walk_i.key && !walk_i.done |-> walk_i.target >= Table)
  end
  `CAY_ASSERT(KeyIndexInRange_A, key_read |-> 32'(walk_i.index) < Buckets)
  if (!RouteLevel) begin : gen_upper_checks
    `CAY_ASSERT(PayloadInRange_A,
                select_read_q && !parity_error_q && found |-> 32'(found_payload) < NextBuckets)
    `CAY_COVER(UpperMiss_C, select_read_q && !parity_error_q && !found)
  end
  `CAY_ASSERT_KNOWN(WalkKnown_A, walk_o)
  `CAY_ASSERT_KNOWN(SlotDoneKnown_A, slot_done_o)

  // Check the memory access
  `CAY_ASSERT(OneRowEnabled_A, $onehot0(macro_row))
  `CAY_ASSERT(OneAccess_A, $onehot0(row_enable) && !(key_read && slot_take))
  `CAY_ASSERT(WordReadForCompare_A, compare_read |-> word_valid)
  `CAY_ASSERT(ReadOnlyWhenAsked_A, word_valid |-> compare_read || read_done)
  `CAY_ASSERT(WriteOnlyForSlot_A, (|(macro_row & macro_write)) |-> access_write)
  for (genvar r = 0; r < Rows; r++) begin : gen_row_check
    `CAY_ASSERT(RowCopyCurrent_A,
                macro_row[r] |-> {macro_word[r], macro_write[r]} == $past(
                    {access_word, access_slot_write}, LatAddress + FanoutStages
                ))
  end

  // Check the slot protocol
  `CAY_ASSERT(MarkerTakesSlot_A, slot_take |=> slot_write_q || slot_read_q)
  `CAY_ASSERT(AccessFromMarker_A, access_write || access_slot_read |-> $past
                                  (slot_take, LatAddress + FanoutStages))

`ifndef SYNTHESIS
  localparam int unsigned SettleWidth = $clog2(LevelLatency + 1);

  logic                   slot_busy_q;
  logic [SettleWidth-1:0] settle_q;
  logic                   settled;

  // Count the cycles since reset until every output record has an input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = (settle_q == SettleWidth'(LevelLatency));

  `CAY_ASSERT(LatencyFixed_A, settled |-> (walk_o.key == $past(walk_i.key, LevelLatency)
                              ) && (walk_o.slot == $past(walk_i.slot, LevelLatency)
                              ) && (walk_o.tag == $past(walk_i.tag, LevelLatency)))
  `CAY_ASSERT(RowsAfterFanout_A, settled |-> macro_row == $past(row_enable,
                                                                LatAddress + FanoutStages))
  `CAY_ASSERT(PassUnchanged_A, settled && !$past(key_read, LevelLatency) |-> walk_o == $past
                               (walk_i, LevelLatency))

  // Follow each slot command from its load to its done pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= 1'b0;
    end else if (slot_load_i) begin
      slot_busy_q <= 1'b1;
    end else if (slot_done_o) begin
      slot_busy_q <= 1'b0;
    end
  end

  `CAY_ASSERT(LoadWhenIdle_A, slot_load_i |-> !slot_busy_q || slot_done_o)
  `CAY_ASSERT(DoneOncePerLoad_A, slot_done_o |-> slot_busy_q && !slot_pending)
  `CAY_ASSERT(SlotHeldUnderMarker_A, slot_busy_q && !slot_done_o && !test_en_i |=> $stable
                                     ({slot_q, slot_data_q}))
  `CAY_ASSERT(AccessOnlyWhenBusy_A, access_write || access_slot_read |-> slot_busy_q)
`endif

  `CAY_COVER(KeyHit_C, select_read_q && !parity_error_q && found)
  `CAY_COVER(KeyMiss_C, select_read_q && !parity_error_q && !found)
  `CAY_COVER(KeyParityError_C, select_read_q && parity_error_q)
  `CAY_COVER(SlotWrite_C, access_write)
  `CAY_COVER(SlotRead_C, access_slot_read)
  `CAY_COVER(BackToBackReads_C, key_read && $past(key_read))

endmodule
