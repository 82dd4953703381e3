// Route result queue

`include "cay_assert.svh"

module cay_route_result
  import cay_route_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Walk from the route level
    input cay_route_walk_t walk_i,

    // Results
    output logic              result_valid_o,
    input  logic              result_ready_i,
    output cay_route_result_t result_o,

    // Credit return and counters
    output logic                                credit_o,
    output logic             [CounterWidth-1:0] lookups_o,
    output logic             [CounterWidth-1:0] parity_count_o,
    output logic                                parity_error_o,
    output cay_route_where_t                    parity_where_o
);

  localparam int unsigned ResultWidth = $bits(cay_route_result_t);
  localparam int unsigned WhereWidth = $bits(cay_route_where_t);
  localparam int unsigned SpareWidth = 1 + ResultWidth + WhereWidth;
  localparam int unsigned QueueDepth = ResultQueueDepth - 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned HeldWidth = $clog2(ResultQueueDepth + 2);

  // Spare delay
  cay_route_result_t                       result_d;
  cay_route_where_t                        where_d;
  logic                                    spare_key;
  cay_route_result_t                       spare_result;
  cay_route_where_t                        spare_where;

  // Result register
  logic                                    done_valid_q;
  cay_route_result_t                       done_q;
  cay_route_where_t                        where_q;
  logic                                    done_error;

  // Queue and output register
  logic                                    handshake;
  logic                                    out_free;
  logic                                    queue_push;
  logic                                    queue_pop;
  logic                                    queue_full;
  logic                                    queue_empty;
  logic              [QueueCountWidth-1:0] queue_count;
  cay_route_result_t                       queue_head;
  logic                                    out_load;
  logic                                    out_valid_q;
  cay_route_result_t                       out_q;
  logic                                    credit_q;

  // Counters
  logic              [   CounterWidth-1:0] lookups_q;
  logic              [   CounterWidth-1:0] parity_count_q;

  // Form the result of a finished walk
  always_comb begin
    result_d        = '0;
    result_d.tag    = walk_i.tag;
    result_d.status = walk_i.status;
    if (walk_i.status == StatusHit) begin
      result_d.next_hop = walk_i.next_hop;
      result_d.length   = walk_i.length;
    end
  end

  assign where_d.target = walk_i.target;
  assign where_d.index  = walk_i.index;

  // Delay by the spare cycles
  cay_delay_line #(
      .Width(SpareWidth),
      .Depth(LatSpare)
  ) u_spare (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({walk_i.key, result_d, where_d}),
      .data_o({spare_key, spare_result, spare_where})
  );

  // Register the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
      where_q      <= '0;
    end else begin
      done_valid_q <= spare_key;
      if (spare_key) begin
        done_q  <= spare_result;
        where_q <= spare_where;
      end
    end
  end

  assign done_error = done_valid_q && (done_q.status == StatusError);

  // Bypass the queue into a free output register when the queue is empty
  assign handshake  = result_valid_o && result_ready_i;
  assign out_free   = !out_valid_q || result_ready_i;
  assign queue_pop  = out_free && !queue_empty;
  assign queue_push = done_valid_q && !(out_free && queue_empty);
  assign out_load   = out_free && (!queue_empty || done_valid_q);

  cay_fifo #(
      .Depth(QueueDepth),
      .Width(ResultWidth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (queue_push),
      .data_i (done_q),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (out_load) begin
      out_q <= queue_empty ? done_q : queue_head;
    end
  end

  assign result_valid_o = out_valid_q;
  assign result_o       = out_q;

  // Return the credit a cycle after the handshake, so that result_ready_i
  // ends at this flop and not in the front end's admission logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= handshake;
    end
  end

  assign credit_o = credit_q;

  // Count keys and parity errors as they enter the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q      <= '0;
      parity_count_q <= '0;
    end else begin
      if (done_valid_q) begin
        lookups_q <= lookups_q + 1'b1;
      end
      if (done_error) begin
        parity_count_q <= parity_count_q + 1'b1;
      end
    end
  end

  assign lookups_o      = lookups_q;
  assign parity_count_o = parity_count_q;
  assign parity_error_o = done_error;
  assign parity_where_o = where_q;

  // Mark record fields that a finished walk no longer needs
  logic unused_walk_bits;
  assign unused_walk_bits = ^{walk_i.slot, walk_i.addr, walk_i.done};

  // Check step latencies and size
  `CAY_ASSERT_INIT(ResultStages_A, (LatResult == 2) && (AtSpare + LatSpare + LatResult == Latency))
  `CAY_ASSERT_INIT(QueueSize_A, ResultQueueDepth >= 2)

`ifndef SYNTHESIS
  logic [HeldWidth-1:0] held;

  assign held = HeldWidth'(queue_count) + HeldWidth'(out_valid_q) + HeldWidth'(done_valid_q);

  `CAY_ASSERT(HeldInRange_A, held <= HeldWidth'(ResultQueueDepth))

  logic miss_zero;

  assign miss_zero = (result_o.next_hop == '0) && (result_o.length == '0);
`endif

  // Check walks
  `CAY_ASSERT_KNOWN(WalkControlKnown_A, {walk_i.key, walk_i.slot})
  `CAY_ASSERT(WalkNotBoth_A, !(walk_i.key && walk_i.slot))
  `CAY_ASSERT(KeyWalkDone_A, walk_i.key |-> walk_i.done)
  `CAY_ASSERT(KeyWalkKnown_A, walk_i.key |-> !$isunknown(walk_i))
  `CAY_ASSERT(KeyReachesRegister_A, walk_i.key |-> ##(LatSpare+1) done_valid_q)
  `CAY_ASSERT(OnlyKeysReachRegister_A, !walk_i.key |-> ##(LatSpare+1) !done_valid_q)

  // Check queue and output
  `CAY_ASSERT(QueueNeverPushedFull_A, !(queue_push && queue_full))
  `CAY_ASSERT(QueueOnlyBehindOutput_A, !queue_empty |-> out_valid_q)
  `CAY_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o)
  `CAY_ASSERT_KNOWN(ReadyKnown_A, result_ready_i)
  `CAY_ASSERT(ResultKnown_A, result_valid_o |-> !$isunknown(result_o))
  `CAY_ASSERT(ResultHeld_A, result_valid_o && !result_ready_i |=> result_valid_o && $stable
                            (result_o))
  `CAY_ASSERT(MissFieldsZero_A, result_valid_o && (result_o.status != StatusHit) |-> miss_zero)
  `CAY_ASSERT(CreditAfterHandshake_A, credit_o == $past(result_valid_o && result_ready_i))
  `CAY_ASSERT(ErrorNeedsKey_A, parity_error_o |-> done_valid_q)

  `CAY_COVER(QueueFull_C, queue_full)
  `CAY_COVER(SinkStalled_C, result_valid_o && !result_ready_i && done_valid_q)
  `CAY_COVER(ParityError_C, parity_error_o)

endmodule
