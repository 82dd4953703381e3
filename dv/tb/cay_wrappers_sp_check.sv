// Single-port SRAM checker

module cay_wrappers_sp_check #(
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 64,
    parameter string Name = "sram_sp"
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrWidth = $clog2(Words);
  localparam int unsigned PoolSize = 64;

  logic ce;
  logic we;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  cay_sram_sp #(
      .Words(Words),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  cay_sram_check_pkg::cay_sram_scoreboard #(
      .Words   (Words),
      .Width   (Width),
      .PoolSize(PoolSize)
  ) board;

  initial begin
    int cycles;
    int reads;
    logic [Width-1:0] held;
    bit held_valid;

    board = new(Name);
    done_o = 1'b0;
    errors_o = 0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

    // Pick addresses at tile edges and a few at random
    board.pool[0] = '0;
    board.pool[1] = AddrWidth'(Words - 1);
    board.pool_edges(2, 16, 256);
    board.pool_edges(16, 32, 2048);
    board.pool_random(32);

    // Read unwritten words to see the random initial contents
    for (int i = 0; i < 32; i++) begin
      @(negedge clk_i);
      ce   = 1'b1;
      we   = 1'b0;
      addr = AddrWidth'((i * Words) / 32);
      @(negedge clk_i);
      ce = 1'b0;
      board.note_initial(i, rdata);
    end
    board.check_initial(32);

    // Random traffic, checking every read and the hold of rdata on idle cycles
    reads = 0;
    held_valid = 1'b0;
    held = '0;
    for (int cycle = 0; cycle <= cycles; cycle++) begin
      int unsigned op;

      @(negedge clk_i);

      // Check the access of the last edge
      if (ce && we) begin
        board.write(addr, wdata);
        held_valid = 1'b0;
      end else if (ce) begin
        reads++;
        board.check_read(addr, rdata);
        held = rdata;
        held_valid = 1'b1;
      end else if (held_valid && (rdata !== held)) begin
        board.errors++;
        if (board.errors < 10) begin
          $display("%s: TEST FAILED rdata changed on an idle cycle", Name);
        end
      end

      // Drive the next access
      op = $urandom_range(9);
      ce = (op < 8) && (cycle < cycles);
      we = op < 4;
      addr = board.random_addr($urandom_range(1) == 0);
      wdata = board.random_word();

      if ((cycle + 1) % 5000 == 0) begin
        $display("%s: %0d cycles, %0d reads, %0d checked, %0d errors", Name, cycle + 1, reads,
                 board.checked, board.errors);
      end
    end

    $display("%s: done, %0d reads, %0d checked, %0d errors", Name, reads, board.checked,
             board.errors);
    errors_o = board.errors;
    done_o   = 1'b1;
  end

endmodule
