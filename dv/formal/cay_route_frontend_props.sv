// Route key admission proof properties

module cay_route_frontend_props
  import cay_route_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                key_valid_i,
    input cay_route_key_t                      key_i,
    input logic                                init_done_i,
    input logic                                credit_i,
    input logic                                slot_req_i,
    input logic                                slot_load_i,
    input cay_route_slot_t                     slot_i,
    input cay_route_vrf_entry_t                slot_data_i,
    input logic                                vrf_clear_i,
    input logic                 [VrfWidth-1:0] vrf_clear_index_i
);

  localparam int unsigned OutstandingWidth = $clog2(ResultQueueDepth + 1) + 1;
  localparam int unsigned CreditWidth = $clog2(ResultQueueDepth + 1);
  localparam int unsigned MarkerDelay = 1 + AtLevel1;
  localparam int unsigned DoneDelay = 1 + AtVrf + 1;

  logic                 key_ready;
  logic                 slot_done;
  cay_route_vrf_entry_t read_data;
  cay_route_walk_t      walk;

  cay_route_frontend u_frontend (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (1'b0),
      .key_valid_i      (key_valid_i),
      .key_ready_o      (key_ready),
      .key_i            (key_i),
      .init_done_i      (init_done_i),
      .credit_i         (credit_i),
      .slot_req_i       (slot_req_i),
      .slot_load_i      (slot_load_i),
      .slot_i           (slot_i),
      .slot_data_i      (slot_data_i),
      .slot_done_o      (slot_done),
      .read_data_o      (read_data),
      .vrf_clear_i      (vrf_clear_i),
      .vrf_clear_index_i(vrf_clear_index_i),
      .walk_o           (walk)
  );

  // Count keys accepted and not yet returned
  logic                        accept;
  logic [OutstandingWidth-1:0] outstanding;

  assign accept = key_valid_i && key_ready;

  cay_formal_count #(
      .Width(OutstandingWidth)
  ) u_outstanding (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .up_i   (accept),
      .down_i (credit_i),
      .count_o(outstanding)
  );

  // Follow a VRF table slot command from its load to its done
  logic vrf_busy_q;
  logic vrf_load_q;
  logic init_q;
  logic init_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vrf_busy_q  <= 1'b0;
      vrf_load_q  <= 1'b0;
      init_q      <= 1'b0;
      init_seen_q <= 1'b0;
    end else begin
      if (slot_load_i) begin
        vrf_busy_q <= 1'b1;
      end else if (slot_done) begin
        vrf_busy_q <= 1'b0;
      end
      vrf_load_q <= slot_load_i;
      init_q     <= init_done_i;
      if (init_done_i) begin
        init_seen_q <= 1'b1;
      end
    end
  end

  // Delay the accepts, the slot requests and the VRF table requests to where they must show
  logic vrf_request;
  logic last_request;
  logic accept_at_walk;
  logic request_at_walk;
  logic request_at_done;

  assign vrf_request = slot_req_i && vrf_load_q;

  cay_delay_line #(
      .Width(1),
      .Depth(1)
  ) u_last_request (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(slot_req_i),
      .data_o(last_request)
  );

  cay_delay_line #(
      .Width(1),
      .Depth(AtLevel1)
  ) u_accept_at_walk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(accept),
      .data_o(accept_at_walk)
  );

  cay_delay_line #(
      .Width(1),
      .Depth(MarkerDelay)
  ) u_request_at_walk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(slot_req_i),
      .data_o(request_at_walk)
  );

  cay_delay_line #(
      .Width(1),
      .Depth(DoneDelay)
  ) u_request_at_done (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(vrf_request),
      .data_o(request_at_done)
  );

  // Note a request in the cycle after a VRF table load, and a result queue place left
  logic request_after_load;
  logic place_left;

  assign request_after_load = (slot_req_i == vrf_load_q);
  assign place_left = (outstanding < OutstandingWidth'(ResultQueueDepth));

  `include "cay_formal_reset.svh"

`ifdef FORMAL
  // Hold clk_i low, so that the slot register's clock gate latch passes its enable in the same
  // step. The proof uses one global clock, and formalff -declockgate turns the gated register
  // into one with that enable.
  always_comb begin
    assume (!clk_i);
  end
`endif

  // Init done comes from a reset flop that is only ever set, and the table is cleared before it
  InitLowInReset_M :
  assume property (@(posedge clk_i) rst_ni || !init_done_i);
  InitStaysHigh_M :
  assume property (@(posedge clk_i) !init_seen_q || init_done_i);
  ClearBeforeInit_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !(vrf_clear_i && init_done_i));

  // Return a credit only for a key that was accepted
  CreditOnlyForKey_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !credit_i || (outstanding != '0));

  // Follow the engine: a VRF table load only while no VRF command is in flight and no marker is
  // within a cycle of the load, and its request in the next cycle as the only request until its
  // done
  LoadWhenIdle_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !slot_load_i || !(vrf_busy_q || slot_req_i || last_request));
  RequestAfterLoad_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !vrf_busy_q || request_after_load);

  // Write each property once, as one expression that Yosys can read without SVA implications
  `define CAY_ROUTE_FRONTEND_PROPERTY(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  // Check the credits
  `CAY_ROUTE_FRONTEND_PROPERTY(OutstandingBounded_P,
                               outstanding <= OutstandingWidth'(ResultQueueDepth))
  `CAY_ROUTE_FRONTEND_PROPERTY(CreditsMatch_P,
                               (32'(u_frontend.credit_q) + 32'(outstanding)) == ResultQueueDepth)
  `CAY_ROUTE_FRONTEND_PROPERTY(AcceptHasCredit_P,
                               !accept || (outstanding < OutstandingWidth'(ResultQueueDepth)))

  // Check ready
  `CAY_ROUTE_FRONTEND_PROPERTY(ReadyLowInSlot_P, !(last_request && key_ready))
  `CAY_ROUTE_FRONTEND_PROPERTY(NoReadyBeforeInit_P, !key_ready || init_q)
  `CAY_ROUTE_FRONTEND_PROPERTY(ReadyWhenPlaceLeft_P,
                               !(init_q && !last_request && place_left) || key_ready)

  // Check the walk records and the VRF table slot
  `CAY_ROUTE_FRONTEND_PROPERTY(KeyAtWalk_P, walk.key == accept_at_walk)
  `CAY_ROUTE_FRONTEND_PROPERTY(MarkerAtWalk_P, walk.slot == request_at_walk)
  `CAY_ROUTE_FRONTEND_PROPERTY(KeyOrMarker_P, !(walk.key && walk.slot))
  `CAY_ROUTE_FRONTEND_PROPERTY(SlotDoneInTime_P, slot_done == request_at_done)

  `undef CAY_ROUTE_FRONTEND_PROPERTY

  ReadyLowInReset_P :
  assert property (@(posedge clk_i) rst_ni || !key_ready);

endmodule
