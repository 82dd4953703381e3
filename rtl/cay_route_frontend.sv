// Route key front end

`include "cay_assert.svh"

module cay_route_frontend
  import cay_route_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Keys
    input  logic           key_valid_i,
    output logic           key_ready_o,
    input  cay_route_key_t key_i,

    // Admission
    input logic init_done_i,
    input logic credit_i,
    input logic slot_req_i,

    // VRF table slot
    input  logic                 slot_load_i,
    input  cay_route_slot_t      slot_i,
    input  cay_route_vrf_entry_t slot_data_i,
    output logic                 slot_done_o,
    output cay_route_vrf_entry_t read_data_o,

    // VRF table clear after reset
    input logic                vrf_clear_i,
    input logic [VrfWidth-1:0] vrf_clear_index_i,

    // Walk start
    output cay_route_walk_t walk_o
);

  localparam int unsigned CreditWidth = $clog2(ResultQueueDepth + 1);
  localparam logic [CreditWidth-1:0] CreditMax = CreditWidth'(ResultQueueDepth);

  // Admission
  logic                                   accept;
  logic                 [CreditWidth-1:0] credit_d;
  logic                 [CreditWidth-1:0] credit_q;
  logic                                   ready_d;
  logic                                   ready_q;
  logic                                   grant_q;

  // Pipeline stages up to the walk start
  logic                                   skid_key_q;
  logic                                   skid_slot_q;
  cay_route_key_t                         skid_data_q;
  logic                                   read_key_q;
  logic                                   read_slot_q;
  cay_route_key_t                         read_data_q;
  logic                                   check_key_q;
  logic                                   check_slot_q;
  cay_route_key_t                         check_data_q;
  cay_route_walk_t                        walk_d;
  cay_route_walk_t                        walk_q;

  // VRF table slot
  cay_route_slot_t                        slot_q;
  cay_route_vrf_entry_t                   slot_data_q;
  logic                                   slot_pending;
  logic                                   slot_access;
  logic                                   slot_write;
  logic                                   slot_access_q;
  logic                                   slot_done_q;
  logic                                   read_done_q;

  // VRF table port
  logic                                   ram_ce_d;
  logic                                   ram_we_d;
  logic                 [   VrfWidth-1:0] ram_addr_d;
  logic                                   ram_ce_q;
  logic                                   ram_we_q;
  logic                                   ram_clear_q;
  logic                 [   VrfWidth-1:0] ram_addr_q;
  cay_route_vrf_entry_t                   ram_wdata;
  cay_route_vrf_entry_t                   ram_rdata;
  logic                                   parity_error;

  // Count credits
  assign accept = key_valid_i && ready_q;

  always_comb begin
    credit_d = credit_q;
    if (accept && !credit_i) begin
      credit_d = credit_q - 1'b1;
    end else if (!accept && credit_i) begin
      credit_d = credit_q + 1'b1;
    end
  end

  // Plan ready a cycle ahead, low in a slot cycle and without a credit
  assign ready_d = init_done_i && !slot_req_i && (credit_d != '0);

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

  assign key_ready_o = ready_q;

  // Register the accepted key or the marker of a slot cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_key_q  <= 1'b0;
      skid_slot_q <= 1'b0;
    end else begin
      skid_key_q  <= accept;
      skid_slot_q <= grant_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_data_q <= '0;
    end else if (accept) begin
      skid_data_q <= key_i;
    end
  end

  // Hold the slot beside the VRF table, taken when its marker leaves the skid stage
  cay_route_slot_reg #(
      .DataBits (VrfEntryBits),
      .Words    (VrfCount),
      .MarkerAge(0),
      .ResetData(1'b1)
  ) u_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .load_i   (slot_load_i),
      .slot_i   (slot_i),
      .data_i   (slot_data_i),
      .marker_i (skid_slot_q),
      .take_o   (slot_access),
      .slot_o   (slot_q),
      .data_o   (slot_data_q),
      .pending_o(slot_pending)
  );

  assign slot_write = slot_q.op == SlotWrite;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_access_q <= 1'b0;
      slot_done_q   <= 1'b0;
      read_done_q   <= 1'b0;
    end else begin
      slot_access_q <= slot_access;
      slot_done_q   <= slot_access_q;
      read_done_q   <= slot_access_q && !ram_we_q;
    end
  end

  // Register the VRF table port for the read stage
  always_comb begin
    ram_ce_d   = 1'b0;
    ram_we_d   = 1'b0;
    ram_addr_d = skid_data_q.vrf;
    if (vrf_clear_i) begin
      ram_ce_d   = 1'b1;
      ram_we_d   = 1'b1;
      ram_addr_d = vrf_clear_index_i;
    end else if (slot_access) begin
      ram_ce_d   = 1'b1;
      ram_we_d   = slot_write;
      ram_addr_d = slot_q.index[VrfWidth-1:0];
    end else if (skid_key_q) begin
      ram_ce_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_ce_q    <= 1'b0;
      ram_we_q    <= 1'b0;
      ram_clear_q <= 1'b0;
      ram_addr_q  <= '0;
    end else begin
      ram_ce_q    <= ram_ce_d;
      ram_we_q    <= ram_we_d;
      ram_clear_q <= vrf_clear_i;
      ram_addr_q  <= ram_addr_d;
    end
  end

  // Write a zero entry for a clear, else the slot entry
  assign ram_wdata = ram_clear_q ? '0 : slot_data_q;

  // Store the VRF table
  cay_sram_sp #(
      .Words(VrfCount),
      .Width(VrfEntryBits)
  ) u_vrf_table (
      .clk_i  (clk_i),
      .ce_i   (ram_ce_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Carry the key beside the table read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_key_q   <= 1'b0;
      read_slot_q  <= 1'b0;
      read_data_q  <= '0;
      check_key_q  <= 1'b0;
      check_slot_q <= 1'b0;
      check_data_q <= '0;
    end else begin
      read_key_q   <= skid_key_q;
      read_slot_q  <= skid_slot_q;
      read_data_q  <= skid_data_q;
      check_key_q  <= read_key_q;
      check_slot_q <= read_slot_q;
      check_data_q <= read_data_q;
    end
  end

  // Check the entry and start the walk
  assign parity_error = ^ram_rdata;

  always_comb begin
    walk_d      = '0;
    walk_d.key  = check_key_q;
    walk_d.slot = check_slot_q;
    walk_d.tag  = check_data_q.tag;
    walk_d.addr = check_data_q.addr;
    if (check_key_q) begin
      if (parity_error) begin
        walk_d.done   = 1'b1;
        walk_d.status = StatusError;
        walk_d.target = TableVrf;
        walk_d.index  = BucketIndexWidth'(check_data_q.vrf);
      end else if (!ram_rdata.valid) begin
        walk_d.done   = 1'b1;
        walk_d.status = StatusNoVrf;
        walk_d.target = TableVrf;
        walk_d.index  = BucketIndexWidth'(check_data_q.vrf);
      end else begin
        walk_d.target = cay_route_table_e'({1'b0, ram_rdata.level});
        walk_d.index  = ram_rdata.index;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= '0;
    end else begin
      walk_q <= walk_d;
    end
  end

  assign walk_o = walk_q;

  // Return the stored entry of a read slot
  assign slot_done_o = slot_done_q;
  assign read_data_o = read_done_q ? ram_rdata : '0;

  // Mark slot index bits above the VRF number
  logic unused_slot_bits;
  assign unused_slot_bits = ^slot_q.index[BucketIndexWidth-1:VrfWidth];

  // Check step latencies
  `CAY_ASSERT_INIT(FrontEndStages_A, (LatFrontEnd == 2) && (LatVrf == 2) && (AtLevel1 == 4))
  `CAY_ASSERT_INIT(VrfIndexFits_A, VrfWidth <= BucketIndexWidth)

  // Check admission and credits
  `CAY_ASSERT_KNOWN(ReadyKnown_A, key_ready_o)
  `CAY_ASSERT_KNOWN(KeyValidKnown_A, key_valid_i)
  `CAY_ASSERT_KNOWN(AdmissionKnown_A, {init_done_i, credit_i, slot_req_i})
  `CAY_ASSERT(AcceptNeedsReady_A, skid_key_q |-> $past(key_ready_o && key_valid_i))
  `CAY_ASSERT(AcceptNeedsCredit_A, accept |-> (credit_q != '0))
  `CAY_ASSERT(CreditInRange_A, credit_q <= CreditMax)
  `CAY_ASSERT(CreditNoOverflow_A, (credit_i && !accept) |-> (credit_q < CreditMax))
  `CAY_ASSERT(ReadyNeedsInit_A, key_ready_o |-> $past(init_done_i))
  `CAY_ASSERT(ReadyNeedsCredit_A, key_ready_o |-> (credit_q != '0))

  // Check slots
  `CAY_ASSERT_KNOWN(SlotControlKnown_A, {slot_load_i, vrf_clear_i, slot_done_o})
  `CAY_ASSERT(SlotReqPulse_A, slot_req_i |=> !slot_req_i)
  `CAY_ASSERT(ReadyLowInSlot_A, grant_q |-> !key_ready_o)
  `CAY_ASSERT(SlotDoneAfterAccess_A, slot_done_o == $past(slot_access_q))
  `CAY_ASSERT(DoneAfterTake_A, slot_done_o |-> !slot_pending)
  `CAY_ASSERT(ReadDataQuiet_A, !slot_done_o |-> (read_data_o == '0))
  `CAY_ASSERT(ClearBeforeInit_A, vrf_clear_i |-> !init_done_i)

  // Check the table port
  `CAY_ASSERT(OneTableAccess_A, $onehot0({skid_key_q, slot_access, vrf_clear_i}))
  `CAY_ASSERT(WriteNeedsEnable_A, ram_we_q |-> ram_ce_q)
  `CAY_ASSERT(KeyReadsTable_A, read_key_q |-> ram_ce_q && !ram_we_q)
  `CAY_ASSERT(ReadKnown_A, check_key_q |-> !$isunknown(ram_rdata))

  // Check pipeline words
  `CAY_ASSERT(SkidNotBoth_A, !(skid_key_q && skid_slot_q))
  `CAY_ASSERT(ReadNotBoth_A, !(read_key_q && read_slot_q))
  `CAY_ASSERT(CheckNotBoth_A, !(check_key_q && check_slot_q))
  `CAY_ASSERT(WalkNotBoth_A, !(walk_o.key && walk_o.slot))
  `CAY_ASSERT_KNOWN(WalkControlKnown_A, {walk_o.key, walk_o.slot})
  `CAY_ASSERT(WalkStartKnown_A, walk_o.key |-> !$isunknown(walk_o))
  `CAY_ASSERT(WalkTargetValid_A, walk_o.key && !walk_o.done |-> walk_o.target != TableVrf)
`ifndef SYNTHESIS
  // Count the cycles since reset, because reset clears the words in flight
  // and the look-back checks below hold only over cycles out of reset
  logic [$clog2(AtLevel1+1)-1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (settle_q != ($clog2(AtLevel1 + 1))'(AtLevel1)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  `CAY_ASSERT(KeyReachesWalk_A, settle_q == ($clog2(AtLevel1 + 1)
                                )'(AtLevel1) |-> walk_o.key == $past(accept, AtLevel1))
  `CAY_ASSERT(MarkerReachesWalk_A, settle_q == ($clog2(AtLevel1 + 1)
                                   )'(AtLevel1) |-> walk_o.slot == $past(grant_q, AtLevel1))
`endif

  `CAY_COVER(CreditsExhausted_C, credit_q == '0)
  `CAY_COVER(SlotWithKeyWaiting_C, grant_q && key_valid_i)
  `CAY_COVER(SlotWrite_C, slot_access && slot_write)
  `CAY_COVER(SlotRead_C, slot_access && !slot_write)
  `CAY_COVER(VrfParityError_C, walk_o.key && (walk_o.status == StatusError))
  `CAY_COVER(NoVrf_C, walk_o.key && (walk_o.status == StatusNoVrf))
  `CAY_COVER(StartAtRoute_C, walk_o.key && !walk_o.done && (walk_o.target == TableRoute))

endmodule
