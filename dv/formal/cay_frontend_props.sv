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
  localparam int unsigned WaitWidth = $clog2(ReadyBound + 2);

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
  logic [OutstandingWidth-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (accept && !credit_return_i) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (credit_return_i && !accept) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Count cycles without a credit return while keys are out
  logic [GapWidth-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if ((outstanding_q == '0) || credit_return_i) begin
      gap_q <= '0;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // Count cycles of low ready with enable high and no slot asked for
  logic [WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!enable_i || slot_req_i || key_ready) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

`ifdef FORMAL

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Remember the last slot request
  logic request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
    end else begin
      request_q <= slot_req_i;
    end
  end

  // Return credits only for accepted keys, and within ReturnGap cycles
  ReturnOnlyAccepted_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !credit_return_i || (outstanding_q != '0));
  ReturnInTime_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (gap_q < GapWidth'(ReturnGap)) || credit_return_i);

  OutstandingBounded_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= OutstandingWidth'(ResultQueueDepth));
  ReadyLowInSlot_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(request_q && key_ready));
  GrantAfterRequest_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_grant == request_q);
  ReadyLowInReset_P :
  assert property (@(posedge clk_i) rst_ni || !key_ready);
  ReadyInTime_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= WaitWidth'(ReadyBound));

`else

  // Check the stimulus
  ReturnOnlyAccepted_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) credit_return_i |-> outstanding_q != '0);
  ReturnInTime_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      ((outstanding_q != '0) && !credit_return_i) [* ReturnGap]
      |=> credit_return_i);

  OutstandingBounded_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= OutstandingWidth'(ResultQueueDepth));
  ReadyLowInSlot_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_req_i |=> !key_ready);
  GrantAfterRequest_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_req_i |=> slot_grant);
  GrantOnlyAfterRequest_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_req_i |=> !slot_grant);
  ReadyLowInReset_P :
  assert property (@(posedge clk_i) !rst_ni |-> !key_ready);
  ReadyInTime_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (enable_i && !slot_req_i && !key_ready) [* ReadyBound]
      |=> !(enable_i && !slot_req_i && !key_ready));

  ReadyRecovered_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (outstanding_q == OutstandingWidth'(ResultQueueDepth)) ##1
      key_ready);

`endif

endmodule
