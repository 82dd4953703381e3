// Clock gate checker

module cay_wrappers_gate_check (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic en;
  logic test_en;
  logic gated_clk;
  int   ticks;
  int   captured;
  int   expected_edges;
  int   gated_edges;

  cay_clock_gate u_dut (
      .clk_i    (clk_i),
      .en_i     (en),
      .test_en_i(test_en),
      .clk_o    (gated_clk)
  );

  // Count edges, and capture a value from the ungated domain on the gated clock
  always_ff @(posedge clk_i) begin
    ticks <= ticks + 1;
    expected_edges <= expected_edges + int'(en || test_en);
  end

  always_ff @(posedge gated_clk) begin
    captured <= ticks;
    gated_edges <= gated_edges + 1;
  end

  initial begin
    int   cycles;
    int   last_edges;
    int   first_tick;
    int   first_expected;
    int   first_gated;
    logic high_before;

    done_o = 1'b0;
    errors_o = 0;
    en = 1'b0;
    test_en = 1'b0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

    // Count from here, because the counters start at random values
    @(negedge clk_i);
    first_tick = ticks;
    first_expected = expected_edges;
    first_gated = gated_edges;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      last_edges = gated_edges;
      en = $urandom_range(2) == 0;
      test_en = $urandom_range(9) == 0;

      // The gated clock must stay low while the clock is low
      #1;
      if (gated_clk !== 1'b0) begin
        errors_o++;
        $display("gate: TEST FAILED gated clock high in the low phase");
      end

      // Change the enable in the high phase, which must not reach clk_o
      @(posedge clk_i);
      #1 high_before = gated_clk;
      if ($urandom_range(1) == 0) en = !en;
      #1;
      if (gated_clk !== high_before) begin
        errors_o++;
        $display("gate: TEST FAILED gated clock changed in the high phase");
      end

      // A flop on the gated clock sees the value from before the edge
      @(negedge clk_i);
      if ((gated_edges != last_edges) && (captured != ticks - 1)) begin
        errors_o++;
        $display("gate: TEST FAILED captured %0d at tick %0d", captured, ticks);
      end
    end

    if ((gated_edges - first_gated) != (expected_edges - first_expected)) begin
      errors_o++;
      $display("gate: TEST FAILED %0d gated edges, expected %0d", gated_edges - first_gated,
               expected_edges - first_expected);
    end
    $display("gate: done, %0d of %0d edges passed, %0d errors", gated_edges - first_gated,
             ticks - first_tick, errors_o);
    done_o = 1'b1;
  end

endmodule
