// Key admission proof properties

module cay_frontend_props
  import cay_acl_pkg::*;
#(
    parameter int unsigned ReturnGap  = 4,
    parameter int unsigned ReadyBound = ReturnGap
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 test_en_i,
    input logic                                 key_valid_i,
    input cay_key_t                             key_i,
    input logic                                 enable_i,
    input logic                                 epoch_i,
    input logic                                 slot_req_i,
    input logic                                 credit_return_i,
    input logic                                 slot_load_i,
    input cay_slot_ctl_t                        slot_ctl_i,
    input logic          [FrontEndSlotBits-1:0] slot_data_i,
    input logic                                 retire_i
);

  localparam int unsigned OutstandingWidth = $clog2(ResultQueueDepth + 1) + 1;
  localparam int unsigned GapWidth = $clog2(ReturnGap + 2);

  logic                                  key_ready;
  logic                                  slot_grant;
  logic                                  accept;
  logic                                  accept_epoch;
  logic                                  rd_valid;
  logic           [FrontEndReadBits-1:0] rd_data;
  cay_trie_req_t                         trie_req;
  cay_range_req_t                        range_req;
  cay_side_t                             side;

  cay_key_frontend u_frontend (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (test_en_i),
      .key_valid_i    (key_valid_i),
      .key_ready_o    (key_ready),
      .key_i          (key_i),
      .enable_i       (enable_i),
      .epoch_i        (epoch_i),
      .slot_req_i     (slot_req_i),
      .slot_grant_o   (slot_grant),
      .credit_return_i(credit_return_i),
      .accept_o       (accept),
      .accept_epoch_o (accept_epoch),
      .slot_load_i    (slot_load_i),
      .slot_ctl_i     (slot_ctl_i),
      .slot_data_i    (slot_data_i),
      .retire_i       (retire_i),
      .rd_valid_o     (rd_valid),
      .rd_data_o      (rd_data),
      .trie_req_o     (trie_req),
      .range_req_o    (range_req),
      .side_o         (side)
  );

  // Count keys accepted and not yet returned
  logic [OutstandingWidth-1:0] outstanding;

  cay_formal_count #(
      .Width(OutstandingWidth)
  ) u_outstanding (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .up_i   (accept),
      .down_i (credit_return_i),
      .count_o(outstanding)
  );

  // Count cycles without a credit return while keys are out
  logic                credit_gap;
  logic [GapWidth-1:0] gap;

  assign credit_gap = (outstanding != '0) && !credit_return_i;

  cay_formal_streak #(
      .Width(GapWidth)
  ) u_gap (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(credit_gap),
      .cycles_o(gap)
  );

  // Note low ready with enable high and no slot asked for
  logic ready_wait;

  assign ready_wait = enable_i && !slot_req_i && !key_ready;

  `include "cay_formal_reset.svh"

  // Return credits only for accepted keys
  ReturnOnlyAccepted_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !credit_return_i || (outstanding != '0));

  // Check the keys out and ready in reset
  OutstandingBounded_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding <= OutstandingWidth'(ResultQueueDepth));
  ReadyLowInReset_P :
  assert property (@(posedge clk_i) rst_ni || !key_ready);

`ifdef FORMAL

  // Remember the last slot request
  logic last_request;

  cay_delay_line #(
      .Width(1),
      .Depth(1)
  ) u_last_request (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(slot_req_i),
      .data_o(last_request)
  );

  // Count cycles of low ready
  localparam int unsigned WaitWidth = $clog2(ReadyBound + 2);

  logic [WaitWidth-1:0] wait_cycles;

  cay_formal_streak #(
      .Width(WaitWidth)
  ) u_wait (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(ready_wait),
      .cycles_o(wait_cycles)
  );

  // Return credits within ReturnGap cycles
  ReturnInTime_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (gap < GapWidth'(ReturnGap)) || credit_return_i);

  ReadyLowInSlot_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(last_request && key_ready));
  GrantAfterRequest_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_grant == last_request);
  ReadyInTime_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_cycles <= WaitWidth'(ReadyBound));

`else

  // Check the stimulus
  ReturnInTime_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      credit_gap [* ReturnGap] |=> credit_return_i);

  ReadyLowInSlot_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_req_i |=> !key_ready);
  GrantAfterRequest_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_req_i |=> slot_grant);
  GrantOnlyAfterRequest_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_req_i |=> !slot_grant);
  ReadyInTime_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_wait [* ReadyBound] |=> !ready_wait);

  ReadyRecovered_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (outstanding == OutstandingWidth'(ResultQueueDepth)) ##1
      key_ready);

`endif

endmodule
