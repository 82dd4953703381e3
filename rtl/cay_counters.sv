// Per-rule packet counters

`include "cay_assert.svh"

module cay_counters
  import cay_acl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // One operation a cycle: a winning key, or a counter read slot
    input logic                      increment_i,
    input logic                      read_i,
    input logic                      clear_i,
    input logic [RuleIndexWidth-1:0] index_i,

    // Read value, two cycles after read_i
    output logic                    read_valid_o,
    output logic [CounterWidth-1:0] read_value_o,

    output logic init_done_o
);

  localparam int unsigned HalfWidth = CounterWidth / 2;
  localparam int unsigned Forwards = 3;

  logic                      sweep_done_q;
  logic [RuleIndexWidth-1:0] sweep_index_q;

  logic                      operation;
  logic                      update;
  logic [      Forwards-1:0] match;
  logic [      Forwards-1:0] select;

  logic                      s1_increment_q;
  logic                      s1_update_q;
  logic                      s1_read_q;
  logic                      s1_clear_q;
  logic [RuleIndexWidth-1:0] s1_index_q;
  logic [      Forwards-1:0] s1_select_q;

  logic                      s2_update_q;
  logic                      s2_read_q;
  logic                      s2_clear_q;
  logic [RuleIndexWidth-1:0] s2_index_q;
  logic [      Forwards-1:0] s2_select_q;
  logic [     HalfWidth-1:0] s2_low_q;
  logic                      s2_carry_q;
  logic [     HalfWidth-1:0] s2_high_q;

  logic                      s3_update_q;
  logic [RuleIndexWidth-1:0] s3_index_q;
  logic [  CounterWidth-1:0] s3_value_q;
  logic                      s4_update_q;
  logic [  CounterWidth-1:0] s4_value_q;
  logic                      s5_update_q;
  logic [     HalfWidth-1:0] s5_high_q;

  logic [  CounterWidth-1:0] rdata;
  logic [     HalfWidth-1:0] s2_new_low;
  logic [     HalfWidth-1:0] low_in;
  logic [       HalfWidth:0] low_sum;
  logic [     HalfWidth-1:0] high_in;
  logic [  CounterWidth-1:0] new_value;
  logic                      mem_we;
  logic [RuleIndexWidth-1:0] mem_waddr;
  logic [  CounterWidth-1:0] mem_wdata;

  // Sweep the memory to zero after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q  <= 1'b0;
      sweep_index_q <= '0;
    end else if (!sweep_done_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == RuleIndexWidth'(RuleCount - 1)) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = sweep_done_q;

  // A read misses the writes of the three updates ahead of it, so forward the
  // youngest of them. The low half is taken at step 1 and the high half one
  // step later, from the same update one stage further on.
  assign operation = increment_i || read_i;
  assign update    = increment_i || (read_i && clear_i);

  assign match[0] = s1_update_q && (s1_index_q == index_i);
  assign match[1] = s2_update_q && (s2_index_q == index_i);
  assign match[2] = s3_update_q && (s3_index_q == index_i);

  assign select[0] = match[0];
  assign select[1] = match[1] && !match[0];
  assign select[2] = match[2] && !match[1] && !match[0];

  // Step 1 control, read issued now
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_increment_q <= 1'b0;
      s1_update_q    <= 1'b0;
      s1_read_q      <= 1'b0;
      s1_clear_q     <= 1'b0;
      s1_select_q    <= '0;
      s2_update_q    <= 1'b0;
      s2_read_q      <= 1'b0;
      s2_clear_q     <= 1'b0;
      s2_select_q    <= '0;
      s3_update_q    <= 1'b0;
      s4_update_q    <= 1'b0;
      s5_update_q    <= 1'b0;
    end else begin
      s1_increment_q <= increment_i;
      s1_update_q    <= update;
      s1_read_q      <= read_i;
      s1_clear_q     <= read_i && clear_i;
      s1_select_q    <= operation ? select : '0;
      s2_update_q    <= s1_update_q;
      s2_read_q      <= s1_read_q;
      s2_clear_q     <= s1_clear_q;
      s2_select_q    <= s1_select_q;
      s3_update_q    <= s2_update_q;
      s4_update_q    <= s3_update_q;
      s5_update_q    <= s4_update_q;
    end
  end

  // Low half: forward, then add one
  assign s2_new_low = s2_clear_q ? '0 : s2_low_q;

  assign low_in = ({HalfWidth{s1_select_q[0]}} & s2_new_low)
                | ({HalfWidth{s1_select_q[1]}} & s3_value_q[HalfWidth-1:0])
                | ({HalfWidth{s1_select_q[2]}} & s4_value_q[HalfWidth-1:0])
                | ({HalfWidth{~|s1_select_q}} & rdata[HalfWidth-1:0]);

  assign low_sum = {1'b0, low_in} + 1'b1;

  // High half: forward from the same update one step later, then add the carry
  assign high_in = ({HalfWidth{s2_select_q[0]}} & s3_value_q[CounterWidth-1:HalfWidth])
                 | ({HalfWidth{s2_select_q[1]}} & s4_value_q[CounterWidth-1:HalfWidth])
                 | ({HalfWidth{s2_select_q[2]}} & s5_high_q)
                 | ({HalfWidth{~|s2_select_q}} & s2_high_q);

  assign new_value = s2_clear_q ? '0 : {high_in + HalfWidth'(s2_carry_q), s2_low_q};

  // Data path registers
  always_ff @(posedge clk_i) begin
    s1_index_q <= index_i;
    s2_index_q <= s1_index_q;
    s2_low_q   <= s1_increment_q ? low_sum[HalfWidth-1:0] : low_in;
    s2_carry_q <= s1_increment_q && low_sum[HalfWidth];
    s2_high_q  <= rdata[CounterWidth-1:HalfWidth];
    s3_index_q <= s2_index_q;
    s3_value_q <= new_value;
    s4_value_q <= s3_value_q;
    s5_high_q  <= s4_value_q[CounterWidth-1:HalfWidth];
  end

  // Return the value before any clear
  assign read_valid_o = s2_read_q;
  assign read_value_o = {high_in, s2_low_q};

  // Write back, or sweep
  assign mem_we    = !sweep_done_q || s3_update_q;
  assign mem_waddr = sweep_done_q ? s3_index_q : sweep_index_q;
  assign mem_wdata = sweep_done_q ? s3_value_q : '0;

  cay_sram_1r1w #(
      .Words(RuleCount),
      .Width(CounterWidth)
  ) u_memory (
      .clk_i  (clk_i),
      .re_i   (operation),
      .raddr_i(index_i),
      .rdata_o(rdata),
      .we_i   (mem_we),
      .waddr_i(mem_waddr),
      .wdata_i(mem_wdata)
  );

  `CAY_ASSERT(OneOperation_A, !(increment_i && read_i))
  `CAY_ASSERT(NoOperationInSweep_A, !sweep_done_q |-> !operation)
  `CAY_ASSERT(NoUpdateInSweep_A, !sweep_done_q |-> !s3_update_q)
  `CAY_ASSERT(LowSelectOneHot_A, $onehot0(s1_select_q))
  `CAY_ASSERT(HighSelectOneHot_A, $onehot0(s2_select_q))
  `CAY_ASSERT(LowSelectsUpdate_A, (s1_select_q & ~{s4_update_q, s3_update_q, s2_update_q}) == '0)
  `CAY_ASSERT(HighSelectsUpdate_A, (s2_select_q & ~{s5_update_q, s4_update_q, s3_update_q}) == '0)

endmodule
