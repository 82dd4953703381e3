// One-read one-write SRAM checker

module cay_wrappers_1r1w_check #(
    parameter int unsigned Words = 128,
    parameter int unsigned Width = 64,
    parameter string Name = "sram_1r1w"
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrWidth = $clog2(Words);
  localparam int unsigned PoolSize = 48;

  logic re;
  logic [AddrWidth-1:0] raddr;
  logic [Width-1:0] rdata;
  logic we;
  logic [AddrWidth-1:0] waddr;
  logic [Width-1:0] wdata;

  cay_sram_1r1w #(
      .Words(Words),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  cay_sram_check_pkg::cay_sram_scoreboard #(
      .Words   (Words),
      .Width   (Width),
      .PoolSize(PoolSize)
  ) board;

  initial begin
    int cycles;
    int reads;
    int collisions;
    int scrambled;

    board = new(Name);
    done_o = 1'b0;
    errors_o = 0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

    // Pick addresses at macro edges and a few at random
    board.pool_edges(0, 16, 128);
    board.pool_random(16);

    // Read unwritten words to see the random initial contents
    for (int i = 0; i < 32; i++) begin
      @(negedge clk_i);
      re = 1'b1;
      raddr = AddrWidth'((i * Words) / 32);
      @(negedge clk_i);
      re = 1'b0;
      board.note_initial(i, rdata);
    end
    board.check_initial(32);

    // Random traffic with reads and writes of the same word in one cycle
    reads = 0;
    collisions = 0;
    scrambled = 0;
    for (int cycle = 0; cycle <= cycles; cycle++) begin
      @(negedge clk_i);

      // Check the read of the last edge, then apply its write to the model
      if (re) begin
        reads++;
        if (we && (waddr == raddr)) begin
          collisions++;
          if ((rdata !== wdata) && (!board.written[raddr] || (rdata !== board.model[raddr]))) begin
            scrambled++;
          end
        end else begin
          board.check_read(raddr, rdata);
        end
      end
      if (we) board.write(waddr, wdata);

      // Drive the next read and write
      re = ($urandom_range(9) < 6) && (cycle < cycles);
      we = ($urandom_range(9) < 6) && (cycle < cycles);
      raddr = board.random_addr($urandom_range(3) != 0);
      waddr = ($urandom_range(4) == 0) ? raddr : board.random_addr($urandom_range(3) != 0);
      wdata = board.random_word();

      if ((cycle + 1) % 5000 == 0) begin
        $display("%s: %0d cycles, %0d reads, %0d checked, %0d collisions, %0d errors", Name,
                 cycle + 1, reads, board.checked, collisions, board.errors);
      end
    end

    // A read that meets a write of its word must not return plausible data
    if ((collisions >= 20) && (scrambled == 0)) begin
      $display("%s: TEST FAILED %0d colliding reads all returned old or new data", Name,
               collisions);
      board.errors++;
    end

    $display("%s: done, %0d reads, %0d checked, %0d of %0d collisions scrambled, %0d errors", Name,
             reads, board.checked, scrambled, collisions, board.errors);
    errors_o = board.errors;
    done_o   = 1'b1;
  end

endmodule
