// Wrapper testbench

module cay_wrappers_tb;

  localparam int unsigned Checkers = 14;

  logic clk = 1'b0;
  logic [Checkers-1:0] done;
  int errors[Checkers];

  always #5 clk = ~clk;

  // Macro-sized single-port arrays and one that stays in flops
  cay_wrappers_sp_check #(
      .Words(1024),
      .Width(1024),
      .Name ("sram_sp 1024x1024")
  ) u_sp_trie (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  cay_wrappers_sp_check #(
      .Words(16384),
      .Width(52),
      .Name ("sram_sp 16384x52")
  ) u_sp_result (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  cay_wrappers_sp_check #(
      .Words(2048),
      .Width(64),
      .Name ("sram_sp 2048x64")
  ) u_sp_action (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  cay_wrappers_sp_check #(
      .Words(64),
      .Width(36),
      .Name ("sram_sp 64x36")
  ) u_sp_small (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  // Trie stage of the small build, on 64-word macros
  cay_wrappers_sp_check #(
      .Words(64),
      .Width(1024),
      .Name ("sram_sp 64x1024")
  ) u_sp_short (
      .clk_i   (clk),
      .done_o  (done[13]),
      .errors_o(errors[13])
  );

  // Counter-sized 1R1W array and one that stays in flops
  cay_wrappers_1r1w_check #(
      .Words(2048),
      .Width(64),
      .Name ("sram_1r1w 2048x64")
  ) u_1r1w_counter (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  cay_wrappers_1r1w_check #(
      .Words(32),
      .Width(20),
      .Name ("sram_1r1w 32x20")
  ) u_1r1w_small (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  // FIFOs of power-of-two and odd depth
  cay_wrappers_fifo_check #(
      .Depth(64),
      .Width(39),
      .Name ("fifo 64x39")
  ) u_fifo_command (
      .clk_i   (clk),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  cay_wrappers_fifo_check #(
      .Depth(5),
      .Width(8),
      .Name ("fifo 5x8")
  ) u_fifo_odd (
      .clk_i   (clk),
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  cay_wrappers_fifo_check #(
      .Depth(2),
      .Width(3),
      .Name ("fifo 2x3")
  ) u_fifo_small (
      .clk_i   (clk),
      .done_o  (done[8]),
      .errors_o(errors[8])
  );

  // Delay lines, including the zero-depth wire
  cay_wrappers_delay_check #(
      .Depth(0),
      .Name ("delay 0")
  ) u_delay_wire (
      .clk_i   (clk),
      .done_o  (done[9]),
      .errors_o(errors[9])
  );

  cay_wrappers_delay_check #(
      .Depth(1),
      .Name ("delay 1")
  ) u_delay_one (
      .clk_i   (clk),
      .done_o  (done[10]),
      .errors_o(errors[10])
  );

  cay_wrappers_delay_check #(
      .Depth(7),
      .Name ("delay 7")
  ) u_delay_seven (
      .clk_i   (clk),
      .done_o  (done[11]),
      .errors_o(errors[11])
  );

  cay_wrappers_gate_check u_gate (
      .clk_i   (clk),
      .done_o  (done[12]),
      .errors_o(errors[12])
  );

  initial begin
    int cycles;
    int total;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
`ifdef CAY_USE_MACROS
    $display("cay_wrappers_tb: macro-tiled arrays, %0d cycles per checker", cycles);
`else
    $display("cay_wrappers_tb: behavioural arrays, %0d cycles per checker", cycles);
`endif

    // Stop at a deadline in case a checker hangs
    fork
      wait (&done);
      begin
        #(64'(cycles) * 40 + 100000);
        $display("cay_wrappers_tb: TEST FAILED timeout, done %b", done);
        $finish;
      end
    join_any

    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", total);
    $finish;
  end

endmodule
