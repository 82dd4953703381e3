// Cayuga-ACL classifier top

`include "cay_assert.svh"

module cay_acl
  import cay_acl_pkg::*;
#(
    parameter bit          SrcTrieEn   = 1'b1,
    parameter bit          PortRangeEn = 1'b1,
    parameter bit          CountersEn  = 1'b1,
    // Reduced sizes, for layout runs only
    parameter int unsigned TrieWords   = StageWords,
    parameter int unsigned TrieResults = ResultEntries,
    parameter int unsigned Banks       = BankCount,
    parameter int unsigned BankRules   = BankEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Keys
    input  logic     key_valid_i,
    output logic     key_ready_o,
    input  cay_key_t key_i,

    // Results
    output logic        result_valid_o,
    input  logic        result_ready_i,
    output cay_result_t result_o,

    // AXI4-Lite register window
    input  logic                    s_axi_awvalid_i,
    output logic                    s_axi_awready_o,
    input  logic [AxiAddrWidth-1:0] s_axi_awaddr_i,
    input  logic [AxiProtWidth-1:0] s_axi_awprot_i,
    input  logic                    s_axi_wvalid_i,
    output logic                    s_axi_wready_o,
    input  logic [AxiDataWidth-1:0] s_axi_wdata_i,
    input  logic [AxiStrbWidth-1:0] s_axi_wstrb_i,
    output logic                    s_axi_bvalid_o,
    input  logic                    s_axi_bready_i,
    output logic [AxiRespWidth-1:0] s_axi_bresp_o,
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    input  logic [AxiAddrWidth-1:0] s_axi_araddr_i,
    input  logic [AxiProtWidth-1:0] s_axi_arprot_i,
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i,
    output logic [AxiDataWidth-1:0] s_axi_rdata_o,
    output logic [AxiRespWidth-1:0] s_axi_rresp_o,

    // Interrupt
    output logic irq_o
);

  // Control between engine, window and pipeline
  logic                                  epoch;
  logic                                  retire;
  logic                                  init_done;
  logic                                  slot_req;
  logic                                  slot_grant;
  logic                                  slot_load;
  cay_slot_ctl_t                         slot_ctl;
  logic           [    SlotDataBits-1:0] slot_data;
  logic                                  key_accept;
  logic                                  key_accept_epoch;
  logic                                  result_fire;

  // Command path
  logic                                  cmd_valid;
  logic                                  cmd_ready;
  cay_cmd_entry_t                        cmd;
  logic                                  halt;
  logic                                  flush;
  logic                                  err_invalid;
  logic                                  err_range;
  logic                                  err_discarded;
  logic                                  engine_busy;
  logic                                  drain_pending;

  // Pipeline between units
  // Without the source trie or the ranges some of these bits have no reader
  /* verilator lint_off UNUSEDSIGNAL */
  cay_trie_req_t                         trie_req;
  cay_range_req_t                        range_req;
  /* verilator lint_on UNUSEDSIGNAL */
  cay_side_t                             side;
  cay_label_t                            src_label;
  cay_label_t                            dst_label;
  logic           [      RangeCount-1:0] src_range;
  logic           [      RangeCount-1:0] dst_range;
  cay_match_t                            match;
  logic                                  lookup;
  logic           [    BankIndexWidth:0] lookup_banks;

  // Read-back and fault returns
  logic                                  frontend_rd_valid;
  logic           [FrontEndReadBits-1:0] frontend_rd_data;
  logic                                  src_trie_rd_valid;
  logic           [    TrieReadBits-1:0] src_trie_rd_data;
  logic                                  dst_trie_rd_valid;
  logic           [    TrieReadBits-1:0] dst_trie_rd_data;
  logic                                  range_rd_valid;
  logic           [   RangeReadBits-1:0] range_rd_data;
  logic                                  array_rd_valid;
  logic           [   ArrayReadBits-1:0] array_rd_data;
  logic                                  resolve_rd_valid;
  logic           [ ResolveReadBits-1:0] resolve_rd_data;
  logic                                  rd_valid;
  logic           [        ReadBits-1:0] rd_data;
  logic                                  src_epoch_fault;
  logic                                  dst_epoch_fault;

  assign result_fire = result_valid_o && result_ready_i;

  // Key front end
  cay_key_frontend u_frontend (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (test_en_i),
      .key_valid_i    (key_valid_i),
      .key_ready_o    (key_ready_o),
      .key_i          (key_i),
      .enable_i       (init_done),
      .epoch_i        (epoch),
      .slot_req_i     (slot_req),
      .slot_grant_o   (slot_grant),
      .credit_return_i(result_fire),
      .accept_o       (key_accept),
      .accept_epoch_o (key_accept_epoch),
      .slot_load_i    (slot_load),
      .slot_ctl_i     (slot_ctl),
      .slot_data_i    (slot_data[FrontEndSlotBits-1:0]),
      .retire_i       (retire),
      .rd_valid_o     (frontend_rd_valid),
      .rd_data_o      (frontend_rd_data),
      .trie_req_o     (trie_req),
      .range_req_o    (range_req),
      .side_o         (side)
  );

  // Source label trie
  if (SrcTrieEn) begin : gen_src_trie
    cay_label_trie #(
        .Direction(1'b0),
        .Words    (TrieWords),
        .Results  (TrieResults)
    ) u_src_trie (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .test_en_i    (test_en_i),
        .epoch_i      (epoch),
        .ctl_i        (trie_req.ctl),
        .addr_i       (trie_req.src_addr),
        .label_o      (src_label),
        .slot_load_i  (slot_load),
        .slot_ctl_i   (slot_ctl),
        .slot_data_i  (slot_data[TrieSlotBits-1:0]),
        .retire_i     (retire),
        .rd_valid_o   (src_trie_rd_valid),
        .rd_data_o    (src_trie_rd_data),
        .epoch_fault_o(src_epoch_fault)
    );
  end else begin : gen_no_src_trie
    assign src_label         = '0;
    assign src_trie_rd_valid = 1'b0;
    assign src_trie_rd_data  = '0;
    assign src_epoch_fault   = 1'b0;
  end

  // Destination label trie
  cay_label_trie #(
      .Direction(1'b1),
      .Words    (TrieWords),
      .Results  (TrieResults)
  ) u_dst_trie (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_en_i),
      .epoch_i      (epoch),
      .ctl_i        (trie_req.ctl),
      .addr_i       (trie_req.dst_addr),
      .label_o      (dst_label),
      .slot_load_i  (slot_load),
      .slot_ctl_i   (slot_ctl),
      .slot_data_i  (slot_data[TrieSlotBits-1:0]),
      .retire_i     (retire),
      .rd_valid_o   (dst_trie_rd_valid),
      .rd_data_o    (dst_trie_rd_data),
      .epoch_fault_o(dst_epoch_fault)
  );

  // Port range encoder
  if (PortRangeEn) begin : gen_range
    cay_port_range u_range (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .test_en_i  (test_en_i),
        .epoch_i    (epoch),
        .req_i      (range_req),
        .src_range_o(src_range),
        .dst_range_o(dst_range),
        .slot_load_i(slot_load),
        .slot_ctl_i (slot_ctl),
        .slot_data_i(slot_data[RangeSlotBits-1:0]),
        .retire_i   (retire),
        .rd_valid_o (range_rd_valid),
        .rd_data_o  (range_rd_data)
    );
  end else begin : gen_no_range
    assign src_range      = '0;
    assign dst_range      = '0;
    assign range_rd_valid = 1'b0;
    assign range_rd_data  = '0;
  end

  // Ternary match array
  cay_tcam_array #(
      .Banks    (Banks),
      .BankRules(BankRules)
  ) u_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .epoch_i       (epoch),
      .side_i        (side),
      .src_label_i   (src_label),
      .dst_label_i   (dst_label),
      .src_range_i   (src_range),
      .dst_range_i   (dst_range),
      .slot_load_i   (slot_load),
      .slot_ctl_i    (slot_ctl),
      .slot_data_i   (slot_data[ArraySlotBits-1:0]),
      .retire_i      (retire),
      .rd_valid_o    (array_rd_valid),
      .rd_data_o     (array_rd_data),
      .match_o       (match),
      .lookup_o      (lookup),
      .lookup_banks_o(lookup_banks)
  );

  // Priority resolve, action and counters
  cay_resolve #(
      .CountersEn(CountersEn)
  ) u_resolve (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .epoch_i       (epoch),
      .match_i       (match),
      .result_valid_o(result_valid_o),
      .result_ready_i(result_ready_i),
      .result_o      (result_o),
      .slot_load_i   (slot_load),
      .slot_ctl_i    (slot_ctl),
      .slot_data_i   (slot_data[ResolveSlotBits-1:0]),
      .retire_i      (retire),
      .rd_valid_o    (resolve_rd_valid),
      .rd_data_o     (resolve_rd_data),
      .init_done_o   (init_done)
  );

  // Merge read-back returns, widened to the widest image. Idle units drive zero.
  assign rd_valid = frontend_rd_valid | src_trie_rd_valid | dst_trie_rd_valid | range_rd_valid
                  | array_rd_valid | resolve_rd_valid;
  assign rd_data  = ReadBits'(frontend_rd_data) | ReadBits'(src_trie_rd_data)
                  | ReadBits'(dst_trie_rd_data) | ReadBits'(range_rd_data)
                  | ReadBits'(array_rd_data) | ReadBits'(resolve_rd_data);

  // Update engine and epoch controller
  cay_update_engine #(
      .SrcTrieEn  (SrcTrieEn),
      .PortRangeEn(PortRangeEn),
      .CountersEn (CountersEn),
      .TrieWords  (TrieWords),
      .TrieResults(TrieResults)
  ) u_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .halt_i         (halt),
      .flush_i        (flush),
      .slot_req_o     (slot_req),
      .slot_grant_i   (slot_grant),
      .slot_load_o    (slot_load),
      .slot_ctl_o     (slot_ctl),
      .slot_data_o    (slot_data),
      .epoch_o        (epoch),
      .retire_o       (retire),
      .accept_i       (key_accept),
      .accept_epoch_i (key_accept_epoch),
      .result_fire_i  (result_fire),
      .result_epoch_i (result_o.epoch),
      .rd_valid_i     (rd_valid),
      .err_invalid_o  (err_invalid),
      .err_range_o    (err_range),
      .err_discarded_o(err_discarded),
      .busy_o         (engine_busy),
      .drain_pending_o(drain_pending)
  );

  // AXI4-Lite register window
  cay_reg_window #(
      .SrcTrieEn  (SrcTrieEn),
      .PortRangeEn(PortRangeEn),
      .CountersEn (CountersEn)
  ) u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awprot_i (s_axi_awprot_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .cmd_valid_o    (cmd_valid),
      .cmd_ready_i    (cmd_ready),
      .cmd_o          (cmd),
      .halt_o         (halt),
      .flush_o        (flush),
      .epoch_i        (epoch),
      .engine_busy_i  (engine_busy),
      .drain_pending_i(drain_pending),
      .init_done_i    (init_done),
      .rd_valid_i     (rd_valid),
      .rd_data_i      (rd_data),
      .err_invalid_i  (err_invalid),
      .err_range_i    (err_range),
      .err_discarded_i(err_discarded),
      .epoch_fault_i  (src_epoch_fault | dst_epoch_fault),
      .lookup_i       (lookup),
      .lookup_banks_i (lookup_banks),
      .irq_o          (irq_o)
  );

`ifndef SYNTHESIS
  // Check every slot register against the destination trie's near copy. Each
  // group loads its own copy from the same engine signals in the same cycle.
  cay_slot_ctl_t                    slot_reference;
  logic          [SlotDataBits-1:0] slot_reference_data;
  logic                             slot_held;

  assign slot_reference      = u_dst_trie.u_slot_near.ctl_o;
  assign slot_reference_data = SlotDataBits'(u_dst_trie.u_slot_near.data_o);
  assign slot_held           = slot_reference.op != SlotIdle;

  `CAY_ASSERT(SlotHeldStable_A, slot_held |=> !slot_held || $stable(slot_reference) && $stable
                                (slot_reference_data))
  `CAY_ASSERT(SlotEpochNext_A, slot_held |-> slot_reference.epoch == !epoch)
  `CAY_ASSERT(
      SlotDstFarAgrees_A,
      (u_dst_trie.u_slot_far.ctl_o == slot_reference) && (u_dst_trie.u_slot_far.data_o == slot_reference_data[TrieFarSlotBits-1:0]))
  `CAY_ASSERT(
      SlotFrontEndAgrees_A,
      (u_frontend.u_slot.ctl_o == slot_reference) && (u_frontend.u_slot.data_o == slot_reference_data[FrontEndSlotBits-1:0]))
  `CAY_ASSERT(
      SlotArrayAgrees_A,
      (u_array.u_slot.ctl_o == slot_reference) && (u_array.u_slot.data_o == slot_reference_data[ArraySlotBits-1:0]))
  `CAY_ASSERT(
      SlotResolveAgrees_A,
      (u_resolve.u_slot.ctl_o == slot_reference) && (u_resolve.u_slot.data_o == slot_reference_data[ResolveSlotBits-1:0]))

  if (SrcTrieEn) begin : gen_src_slot_check
    `CAY_ASSERT(SlotSrcNearAgrees_A,
                (gen_src_trie.u_src_trie.u_slot_near.ctl_o == slot_reference)
                && (gen_src_trie.u_src_trie.u_slot_near.data_o
                    == slot_reference_data[TrieNearSlotBits-1:0]))
    `CAY_ASSERT(SlotSrcFarAgrees_A,
                (gen_src_trie.u_src_trie.u_slot_far.ctl_o == slot_reference)
                && (gen_src_trie.u_src_trie.u_slot_far.data_o
                    == slot_reference_data[TrieFarSlotBits-1:0]))
  end

  if (PortRangeEn) begin : gen_range_slot_check
    `CAY_ASSERT(SlotRangeAgrees_A,
                (gen_range.u_range.u_slot.ctl_o == slot_reference)
                && (gen_range.u_range.u_slot.data_o == slot_reference_data[RangeSlotBits-1:0]))
  end
`endif

  // Latency budget adds up
  `CAY_ASSERT_INIT(LatencyBudget_A, LatencySum == Latency)

  // Outputs known and quiet while not ready
  `CAY_ASSERT_KNOWN(KeyReadyKnown_A, key_ready_o)
  `CAY_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o)
  `CAY_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `CAY_ASSERT(NoKeyBeforeInit_A, !init_done |-> !key_ready_o)
  `CAY_ASSERT(OneReadReturn_A, $onehot0({frontend_rd_valid, src_trie_rd_valid, dst_trie_rd_valid,
                                         range_rd_valid, array_rd_valid, resolve_rd_valid}))

  // Result stable while stalled
  `CAY_ASSERT(ResultStable_A, result_valid_o && !result_ready_i |=> $stable(result_o)
                              && result_valid_o)

endmodule
