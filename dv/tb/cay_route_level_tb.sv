// Bucket level testbench

module cay_route_level_tb;
  import cay_route_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned TimeLimit = 50_000_000;

  logic clk = 1'b0;
  logic upper_active = 1'b0;
  logic route_active = 1'b0;
  logic level1_active = 1'b0;
  logic upper_clk;
  logic route_clk;
  logic level1_clk;

  always #(HalfPeriod) clk = ~clk;

  // Clock only the level that the test names
  assign upper_clk  = clk & upper_active;
  assign route_clk  = clk & route_active;
  assign level1_clk = clk & level1_active;

  initial begin
    if ($test$plusargs("ROUTE")) route_active = 1'b1;
    else if ($test$plusargs("LEVEL1")) level1_active = 1'b1;
    else upper_active = 1'b1;
  end

  cay_route_level_bench #(
      .Table       (TableLevel3),
      .Buckets     (Level3Buckets),
      .RowWords    (MacroRowWords),
      .WordBits    (UpperWordBits),
      .Entries     (UpperEntries),
      .NextBuckets (RouteBuckets),
      .FanoutStages(Level3FanoutStages),
      .MuxStages   (Level3MuxStages),
      .Name        ("upper")
  ) u_upper (
      .clk_i   (upper_clk),
      .active_i(upper_active)
  );

  cay_route_level_bench #(
      .Table       (TableRoute),
      .Buckets     (RouteBuckets),
      .RowWords    (MacroRowWords),
      .WordBits    (RouteWordBits),
      .Entries     (RouteEntries),
      .NextBuckets (RouteBuckets),
      .FanoutStages(RouteFanoutStages),
      .MuxStages   (RouteMuxStages),
      .Name        ("route")
  ) u_route (
      .clk_i   (route_clk),
      .active_i(route_active)
  );

  cay_route_level_bench #(
      .Table       (TableLevel1),
      .Buckets     (Level1Buckets),
      .RowWords    (Level1RowWords),
      .WordBits    (UpperWordBits),
      .Entries     (UpperEntries),
      .NextBuckets (Level2Buckets),
      .FanoutStages(Level1FanoutStages),
      .MuxStages   (Level1MuxStages),
      .Name        ("level1")
  ) u_level1 (
      .clk_i   (level1_clk),
      .active_i(level1_active)
  );

  // Stop a hung run
  initial begin
    #(TimeLimit);
    $display("TEST FAILED (time limit)");
    $finish;
  end

endmodule
