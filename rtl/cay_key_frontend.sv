// Key front end

`include "cay_assert.svh"

module cay_key_frontend
  import cay_acl_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  test_en_i,
    input  logic                                  key_valid_i,
    output logic                                  key_ready_o,
    input  cay_key_t                              key_i,
    input  logic                                  enable_i,
    input  logic                                  epoch_i,
    input  logic                                  slot_req_i,
    output logic                                  slot_grant_o,
    input  logic                                  credit_return_i,
    output logic                                  accept_o,
    output logic                                  accept_epoch_o,
    input  logic                                  slot_load_i,
    input  cay_slot_ctl_t                         slot_ctl_i,
    input  logic           [FrontEndSlotBits-1:0] slot_data_i,
    input  logic                                  retire_i,
    output logic                                  rd_valid_o,
    output logic           [FrontEndReadBits-1:0] rd_data_o,
    output cay_trie_req_t                         trie_req_o,
    output cay_range_req_t                        range_req_o,
    output cay_side_t                             side_o
);

  localparam int unsigned CopyCount = EpochCount;
  localparam int unsigned CreditWidth = $clog2(ResultQueueDepth + 1);
  localparam logic [CreditWidth-1:0] CreditMax = CreditWidth'(ResultQueueDepth);
  localparam int unsigned ClassIndexWidth = $clog2(ClassCount);
  localparam int unsigned ReadWidth = FrontEndReadBits;
  localparam int unsigned SideWidth = $bits(cay_side_t);
  localparam int unsigned RangeDelay = AtRange - AtTrie + 1;
  localparam int unsigned AssemblyDelay = AtAssembly - AtRange;

  logic                                                    accept;
  logic             [     CreditWidth-1:0]                 credit_d;
  logic             [     CreditWidth-1:0]                 credit_q;
  logic                                                    ready_d;
  logic                                                    ready_q;
  logic                                                    grant_q;
  cay_pipe_ctl_t                                           in_ctl_q;
  cay_key_t                                                in_key_q;
  cay_class_entry_t [       CopyCount-1:0][ClassCount-1:0] class_q;
  logic             [       CopyCount-1:0][ BankCount-1:0] default_mask_q;
  cay_class_entry_t [      ClassCount-1:0]                 lookup_entries;
  logic             [      ClassCount-1:0]                 class_match;
  logic             [      ClassCount-1:0]                 class_first;
  logic             [       BankCount-1:0]                 bank_mask;
  logic                                                    slot_here;
  logic                                                    class_slot;
  logic                                                    mask_slot;
  logic                                                    class_write;
  logic                                                    mask_write;
  logic                                                    table_read;
  logic             [ ClassIndexWidth-1:0]                 class_index;
  cay_class_entry_t                                        class_image;
  logic             [       BankCount-1:0]                 mask_image;
  logic             [       ReadWidth-1:0]                 read_image;
  logic                                                    rd_valid_q;
  logic             [       ReadWidth-1:0]                 rd_image_q;
  cay_pipe_ctl_t                                           trie_ctl_q;
  logic             [       AddrWidth-1:0]                 trie_src_addr_q;
  logic             [       AddrWidth-1:0]                 trie_dst_addr_q;
  cay_side_t                                               side_d;
  cay_side_t                                               side_range;
  cay_side_t                                               side_assembly;
  cay_slot_ctl_t                                           slot_q;
  logic             [FrontEndSlotBits-1:0]                 slot_data_q;

  // Count credits
  assign accept = key_valid_i && ready_q;

  always_comb begin
    credit_d = credit_q;
    if (accept && !credit_return_i) begin
      credit_d = credit_q - 1'b1;
    end else if (!accept && credit_return_i) begin
      credit_d = credit_q + 1'b1;
    end
  end

  // Plan ready one cycle ahead so that an accepted key never waits in the skid stage
  assign ready_d = enable_i && !slot_req_i && (credit_d != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditMax;
      ready_q  <= 1'b0;
      grant_q  <= 1'b0;
    end else begin
      credit_q <= credit_d;
      ready_q  <= ready_d;
      grant_q  <= slot_req_i;
    end
  end

  assign key_ready_o    = ready_q;
  assign slot_grant_o   = grant_q;
  assign accept_o       = accept;
  assign accept_epoch_o = epoch_i;

  // Register the key in the skid stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ctl_q <= '0;
    end else begin
      in_ctl_q.valid <= accept;
      in_ctl_q.slot  <= grant_q;
      in_ctl_q.epoch <= epoch_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_key_q <= key_i;
    end
  end

  // Hold the slot beside the class table
  cay_slot_reg #(
      .DataBits(FrontEndSlotBits)
  ) u_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .load_i   (slot_load_i),
      .ctl_i    (slot_ctl_i),
      .data_i   (slot_data_i),
      .ctl_o    (slot_q),
      .data_o   (slot_data_q)
  );

  // Decode slot at the class table read point
  assign slot_here = slot_decode(in_ctl_q.slot, slot_q, 1'b1).here;
  assign class_slot = slot_decode(in_ctl_q.slot, slot_q, slot_q.table_id == TableClass).here;
  assign mask_slot = slot_decode(in_ctl_q.slot, slot_q, slot_q.table_id == TableDefaultMask).here;
  assign class_write = slot_decode(in_ctl_q.slot, slot_q, slot_q.table_id == TableClass).write;
  assign mask_write = slot_decode(in_ctl_q.slot, slot_q, slot_q.table_id == TableDefaultMask).write;
  assign table_read = (class_slot || mask_slot) && (slot_q.op == SlotRead);
  assign class_index = slot_q.index[ClassIndexWidth-1:0];
  assign class_image = slot_data_q[ClassEntryBits-1:0];
  assign mask_image = slot_data_q[BankCount-1:0];

  // Store two copies of the class table
  for (genvar c = 0; c < CopyCount; c++) begin : gen_copy
    logic copy_write;
    logic copy_retire;

    assign copy_write  = slot_q.epoch == 1'(c);
    assign copy_retire = retire_i && (epoch_i != 1'(c));

    for (genvar i = 0; i < ClassCount; i++) begin : gen_entry
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          class_q[c][i] <= '0;
        end else if (class_write && copy_write && (class_index == ClassIndexWidth'(i))) begin
          class_q[c][i] <= class_image;
        end else if (copy_retire) begin
          class_q[c][i] <= class_q[1-c][i];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        default_mask_q[c] <= '1;
      end else if (mask_write && copy_write) begin
        default_mask_q[c] <= mask_image;
      end else if (copy_retire) begin
        default_mask_q[c] <= default_mask_q[1-c];
      end
    end
  end

  // Match class entries of the key's epoch
  assign lookup_entries = class_q[in_ctl_q.epoch];

  for (genvar i = 0; i < ClassCount; i++) begin : gen_match
    logic vrf_equal;
    logic next_hdr_equal;

    assign vrf_equal = ((in_key_q.vrf ^ lookup_entries[i].vrf_value)
                        & lookup_entries[i].vrf_care) == '0;
    assign next_hdr_equal = ((in_key_q.next_hdr ^ lookup_entries[i].next_hdr_value)
                             & lookup_entries[i].next_hdr_care) == '0;
    assign class_match[i] = lookup_entries[i].valid && vrf_equal && next_hdr_equal;
  end

  // Keep the lowest matching entry
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned i = 0; i < ClassCount; i++) begin
      class_first[i] = class_match[i] && !seen;
      seen = seen || class_match[i];
    end
  end

  // Select its mask, or the default on a miss
  always_comb begin
    bank_mask = (class_match == '0) ? default_mask_q[in_ctl_q.epoch] : '0;
    for (int unsigned i = 0; i < ClassCount; i++) begin
      bank_mask = bank_mask | ({BankCount{class_first[i]}} & lookup_entries[i].bank_mask);
    end
  end

  // Read back one entry
  assign read_image = class_slot ? ReadWidth'(class_q[slot_q.epoch][class_index])
                                 : ReadWidth'(default_mask_q[slot_q.epoch]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= table_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_read) begin
      rd_image_q <= read_image;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_data_o  = rd_valid_q ? rd_image_q : '0;

  // Register the trie request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trie_ctl_q <= '0;
    end else begin
      trie_ctl_q <= in_ctl_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_ctl_q.valid) begin
      trie_src_addr_q <= in_key_q.src_addr;
      trie_dst_addr_q <= in_key_q.dst_addr;
    end
  end

  assign trie_req_o.ctl      = trie_ctl_q;
  assign trie_req_o.src_addr = trie_src_addr_q;
  assign trie_req_o.dst_addr = trie_dst_addr_q;

  // Carry the other fields beside the tries
  always_comb begin
    side_d           = '0;
    side_d.ctl       = in_ctl_q;
    side_d.tag       = in_key_q.tag;
    side_d.bank_mask = bank_mask;
    side_d.src_port  = in_key_q.src_port;
    side_d.dst_port  = in_key_q.dst_port;
    side_d.next_hdr  = in_key_q.next_hdr;
    side_d.tcp_flags = in_key_q.tcp_flags;
    side_d.dscp      = in_key_q.dscp;
    side_d.vrf       = in_key_q.vrf;
  end

  // Delay to the range encoder
  cay_delay_line #(
      .Width(SideWidth),
      .Depth(RangeDelay)
  ) u_range_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(side_d),
      .data_o(side_range)
  );

  assign range_req_o.ctl      = side_range.ctl;
  assign range_req_o.src_port = side_range.src_port;
  assign range_req_o.dst_port = side_range.dst_port;

  // Delay to key assembly
  cay_delay_line #(
      .Width(SideWidth),
      .Depth(AssemblyDelay)
  ) u_assembly_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(side_range),
      .data_o(side_assembly)
  );

  assign side_o = side_assembly;

  // Mark slot fields that no table here uses
  logic unused_slot_bits;
  assign unused_slot_bits = ^{slot_q.clear, slot_q.index[CmdIndexWidth-1:ClassIndexWidth]};

  // Check stage count and read width
  `CAY_ASSERT_INIT(FrontEndStages_A, LatFrontEnd == 2)
  `CAY_ASSERT_INIT(
      ReadWidthFits_A,
      (ReadWidth >= BankCount) && (ReadWidth >= ClassEntryBits) && (ReadWidth <= ReadBits))

  // Check admission and credits
  `CAY_ASSERT_KNOWN(ReadyKnown_A, key_ready_o)
  `CAY_ASSERT_KNOWN(GrantKnown_A, slot_grant_o)
  `CAY_ASSERT_KNOWN(AcceptKnown_A, accept_o)
  `CAY_ASSERT_KNOWN(CreditReturnKnown_A, credit_return_i)
  `CAY_ASSERT(AcceptNeedsReady_A, accept_o |-> key_ready_o)
  `CAY_ASSERT(AcceptNeedsCredit_A, accept_o |-> (credit_q != '0))
  `CAY_ASSERT(CreditInRange_A, credit_q <= CreditMax)
  `CAY_ASSERT(CreditNoOverflow_A, (credit_return_i && !accept_o) |-> (credit_q < CreditMax))
  `CAY_ASSERT(ReadyNeedsEnable_A, key_ready_o |-> $past(enable_i))

  // Check slots
  `CAY_ASSERT(SlotReqPulse_A, slot_req_i |=> !slot_req_i)
  `CAY_ASSERT(ReadyLowInSlot_A, slot_grant_o |-> !key_ready_o)
  `CAY_ASSERT(ClassIndexInRange_A, class_slot |-> (slot_q.index < CmdIndexWidth'(ClassCount)))
  `CAY_ASSERT(MaskIndexInRange_A, mask_slot |-> (slot_q.index == '0))
  `CAY_ASSERT(NoWriteAtRetire_A, (class_write || mask_write) |-> !retire_i)
  `CAY_ASSERT(SlotOpKnown_A, slot_here |-> (slot_q.op inside {SlotWrite, SlotRead}))

  // Check pipeline words
  `CAY_ASSERT(SkidNotBoth_A, !(in_ctl_q.valid && in_ctl_q.slot))
  `CAY_ASSERT(TrieNotBoth_A, !(trie_req_o.ctl.valid && trie_req_o.ctl.slot))
  `CAY_ASSERT(RangeNotBoth_A, !(range_req_o.ctl.valid && range_req_o.ctl.slot))
  `CAY_ASSERT(SideNotBoth_A, !(side_o.ctl.valid && side_o.ctl.slot))
  // Look back only over cycles out of reset, because reset clears the words in flight
  `CAY_ASSERT(KeyReachesTrie_A, $past(rst_ni, 1) && $past(rst_ni, AtTrie)
                                |-> trie_req_o.ctl.valid == $past(accept_o, AtTrie))
  `CAY_ASSERT(MarkerReachesTrie_A, $past(rst_ni, 1) && $past(rst_ni, AtTrie)
                                   |-> trie_req_o.ctl.slot == $past(slot_grant_o, AtTrie))
  `CAY_ASSERT(BankOneHot_A, $onehot0(class_first))
  `CAY_ASSERT(ReadDataQuiet_A, !rd_valid_o |-> (rd_data_o == '0))

  `CAY_COVER(CreditsExhausted_C, credit_q == '0)
  `CAY_COVER(SlotWithKeyWaiting_C, slot_grant_o && key_valid_i)
  `CAY_COVER(ClassHit_C, in_ctl_q.valid && (class_match != '0))

endmodule
