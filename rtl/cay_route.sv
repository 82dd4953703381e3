// Route lookup top

`include "cay_assert.svh"

module cay_route
  import cay_route_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Keys
    input  logic           key_valid_i,
    output logic           key_ready_o,
    input  cay_route_key_t key_i,

    // Results
    output logic              result_valid_o,
    input  logic              result_ready_i,
    output cay_route_result_t result_o,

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

  // Command path between window and engine
  logic                                              cmd_valid;
  cay_route_fifo_entry_t                             cmd;
  logic                                              cmd_pop;
  logic                                              halt;
  logic                                              flush;
  cay_route_cmd_errors_t                             cmd_errors;
  logic                                              engine_busy;
  logic                                              init_done;
  logic                                              readback_done;
  logic                  [StagingWordIndexWidth-1:0] readback_word;
  logic                  [             RegWidth-1:0] readback_data;

  // Slots
  logic                                              slot_req;
  logic                  [           TableCount-1:0] slot_load;
  cay_route_slot_t                                   slot;
  logic                  [        UpperWordBits-1:0] slot_data;
  logic                  [           TableCount-1:0] slot_done;
  logic                  [        UpperWordBits-1:0] read_data;
  cay_route_vrf_entry_t                              vrf_read_data;
  logic                  [        UpperWordBits-1:0] level1_read_data;
  logic                  [        UpperWordBits-1:0] level2_read_data;
  logic                  [        UpperWordBits-1:0] level3_read_data;
  logic                  [        RouteWordBits-1:0] route_read_data;
  logic                                              vrf_clear;
  logic                  [             VrfWidth-1:0] vrf_clear_index;

  // Walk between units
  cay_route_walk_t                                   walk_start;
  cay_route_walk_t                                   walk_level1;
  cay_route_walk_t                                   walk_level2;
  cay_route_walk_t                                   walk_level3;
  cay_route_walk_t                                   walk_route;

  // Result returns
  logic                                              credit;
  logic                  [         CounterWidth-1:0] lookups;
  logic                  [         CounterWidth-1:0] parity_count;
  logic                                              parity_error;
  cay_route_where_t                                  parity_where;

  // Key front end and VRF table
  cay_route_frontend u_frontend (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .key_valid_i      (key_valid_i),
      .key_ready_o      (key_ready_o),
      .key_i            (key_i),
      .init_done_i      (init_done),
      .credit_i         (credit),
      .slot_req_i       (slot_req),
      .slot_load_i      (slot_load[TableVrf]),
      .slot_i           (slot),
      .slot_data_i      (cay_route_vrf_entry_t'(slot_data[VrfEntryBits-1:0])),
      .slot_done_o      (slot_done[TableVrf]),
      .read_data_o      (vrf_read_data),
      .vrf_clear_i      (vrf_clear),
      .vrf_clear_index_i(vrf_clear_index),
      .walk_o           (walk_start)
  );

  // Bucket levels
  cay_route_level #(
      .Table       (TableLevel1),
      .Buckets     (Level1Buckets),
      .RowWords    (Level1RowWords),
      .WordBits    (UpperWordBits),
      .Entries     (UpperEntries),
      .NextBuckets (Level2Buckets),
      .FanoutStages(Level1FanoutStages),
      .MuxStages   (Level1MuxStages)
  ) u_level1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .walk_i     (walk_start),
      .walk_o     (walk_level1),
      .slot_load_i(slot_load[TableLevel1]),
      .slot_i     (slot),
      .slot_data_i(slot_data),
      .slot_done_o(slot_done[TableLevel1]),
      .read_data_o(level1_read_data)
  );

  cay_route_level #(
      .Table       (TableLevel2),
      .Buckets     (Level2Buckets),
      .RowWords    (MacroRowWords),
      .WordBits    (UpperWordBits),
      .Entries     (UpperEntries),
      .NextBuckets (Level3Buckets),
      .FanoutStages(Level2FanoutStages),
      .MuxStages   (Level2MuxStages)
  ) u_level2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .walk_i     (walk_level1),
      .walk_o     (walk_level2),
      .slot_load_i(slot_load[TableLevel2]),
      .slot_i     (slot),
      .slot_data_i(slot_data),
      .slot_done_o(slot_done[TableLevel2]),
      .read_data_o(level2_read_data)
  );

  cay_route_level #(
      .Table       (TableLevel3),
      .Buckets     (Level3Buckets),
      .RowWords    (MacroRowWords),
      .WordBits    (UpperWordBits),
      .Entries     (UpperEntries),
      .NextBuckets (RouteBuckets),
      .FanoutStages(Level3FanoutStages),
      .MuxStages   (Level3MuxStages)
  ) u_level3 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .walk_i     (walk_level2),
      .walk_o     (walk_level3),
      .slot_load_i(slot_load[TableLevel3]),
      .slot_i     (slot),
      .slot_data_i(slot_data),
      .slot_done_o(slot_done[TableLevel3]),
      .read_data_o(level3_read_data)
  );

  cay_route_level #(
      .Table       (TableRoute),
      .Buckets     (RouteBuckets),
      .RowWords    (MacroRowWords),
      .WordBits    (RouteWordBits),
      .Entries     (RouteEntries),
      .NextBuckets (RouteBuckets),
      .FanoutStages(RouteFanoutStages),
      .MuxStages   (RouteMuxStages)
  ) u_route (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .walk_i     (walk_level3),
      .walk_o     (walk_route),
      .slot_load_i(slot_load[TableRoute]),
      .slot_i     (slot),
      .slot_data_i(slot_data[RouteWordBits-1:0]),
      .slot_done_o(slot_done[TableRoute]),
      .read_data_o(route_read_data)
  );

  // Result queue and counters
  cay_route_result u_result (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .walk_i        (walk_route),
      .result_valid_o(result_valid_o),
      .result_ready_i(result_ready_i),
      .result_o      (result_o),
      .credit_o      (credit),
      .lookups_o     (lookups),
      .parity_count_o(parity_count),
      .parity_error_o(parity_error),
      .parity_where_o(parity_where)
  );

  // Gather the read data of the unit whose slot is done
  always_comb begin
    read_data = '0;
    if (slot_done[TableVrf]) begin
      read_data = read_data | UpperWordBits'(vrf_read_data);
    end
    if (slot_done[TableLevel1]) begin
      read_data = read_data | level1_read_data;
    end
    if (slot_done[TableLevel2]) begin
      read_data = read_data | level2_read_data;
    end
    if (slot_done[TableLevel3]) begin
      read_data = read_data | level3_read_data;
    end
    if (slot_done[TableRoute]) begin
      read_data = read_data | UpperWordBits'(route_read_data);
    end
  end

  // Update engine
  cay_route_engine u_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .cmd_pop_o        (cmd_pop),
      .halt_i           (halt),
      .flush_i          (flush),
      .errors_o         (cmd_errors),
      .busy_o           (engine_busy),
      .init_done_o      (init_done),
      .readback_done_o  (readback_done),
      .readback_word_i  (readback_word),
      .readback_data_o  (readback_data),
      .slot_req_o       (slot_req),
      .slot_load_o      (slot_load),
      .slot_o           (slot),
      .slot_data_o      (slot_data),
      .slot_done_i      (|slot_done),
      .read_data_i      (read_data),
      .vrf_clear_o      (vrf_clear),
      .vrf_clear_index_o(vrf_clear_index)
  );

  // Register window
  cay_route_window u_window (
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
      .irq_o          (irq_o),
      .cmd_valid_o    (cmd_valid),
      .cmd_o          (cmd),
      .cmd_pop_i      (cmd_pop),
      .halt_o         (halt),
      .flush_o        (flush),
      .errors_i       (cmd_errors),
      .engine_busy_i  (engine_busy),
      .init_done_i    (init_done),
      .readback_done_i(readback_done),
      .readback_word_o(readback_word),
      .readback_data_i(readback_data),
      .lookups_i      (lookups),
      .parity_count_i (parity_count),
      .parity_error_i (parity_error),
      .parity_where_i (parity_where)
  );

  // Check the latency budget and the one-command-in-flight rule
  `CAY_ASSERT_INIT(LatencyBudget_A, LatencySum == Latency)
  `CAY_ASSERT(OneSlotDone_A, $onehot0(slot_done))
  `CAY_ASSERT(OneSlotLoad_A, $onehot0(slot_load))
  `CAY_ASSERT_KNOWN(KeyReadyKnown_A, key_ready_o)
  `CAY_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o)
  `CAY_ASSERT_KNOWN(IrqKnown_A, irq_o)

endmodule
