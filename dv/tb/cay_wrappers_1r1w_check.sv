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

  logic [Width-1:0] model[Words];
  bit written[Words];
  logic [AddrWidth-1:0] pool[PoolSize];

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value = '0;
    for (int i = 0; i < (Width + 31) / 32; i++) begin
      value = (value << 32) | Width'($urandom);
    end
    return value;
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr();
    if ($urandom_range(3) != 0) begin
      return pool[$urandom_range(PoolSize-1)];
    end
    return AddrWidth'($urandom_range(Words - 1));
  endfunction

  initial begin
    int cycles;
    int reads;
    int checked;
    int collisions;
    int scrambled;
    int distinct;
    logic [Width-1:0] first_value;

    done_o = 1'b0;
    errors_o = 0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

    // Pick addresses at macro edges and a few at random
    for (int i = 0; i < PoolSize; i++) begin
      if (i < 16) begin
        pool[i] = AddrWidth'((((i / 2) * 128) + (i % 2) * 127) % Words);
      end else begin
        pool[i] = AddrWidth'($urandom_range(Words - 1));
      end
    end

    // Read unwritten words to see the random initial contents
    distinct = 0;
    for (int i = 0; i < 32; i++) begin
      @(negedge clk_i);
      re = 1'b1;
      raddr = AddrWidth'((i * Words) / 32);
      @(negedge clk_i);
      re = 1'b0;
      if (i == 0) first_value = rdata;
      else if (rdata != first_value) distinct++;
    end
    if (distinct == 0) begin
      $display("%s: TEST FAILED initial contents are all %h", Name, first_value);
      errors_o++;
    end else begin
      $display("%s: initial contents random, %0d of 31 reads differ from the first", Name,
               distinct);
    end

    // Random traffic with reads and writes of the same word in one cycle
    reads = 0;
    checked = 0;
    collisions = 0;
    scrambled = 0;
    for (int cycle = 0; cycle <= cycles; cycle++) begin
      @(negedge clk_i);

      // Check the read of the last edge, then apply its write to the model
      if (re) begin
        reads++;
        if (we && (waddr == raddr)) begin
          collisions++;
          if ((rdata !== wdata) && (!written[raddr] || (rdata !== model[raddr]))) begin
            scrambled++;
          end
        end else if (written[raddr]) begin
          checked++;
          if (rdata !== model[raddr]) begin
            errors_o++;
            if (errors_o < 10) begin
              $display("%s: TEST FAILED read %h gave %h, expected %h", Name, raddr, rdata,
                       model[raddr]);
            end
          end
        end
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end

      // Drive the next read and write
      re = ($urandom_range(9) < 6) && (cycle < cycles);
      we = ($urandom_range(9) < 6) && (cycle < cycles);
      raddr = random_addr();
      waddr = ($urandom_range(4) == 0) ? raddr : random_addr();
      wdata = random_word();

      if ((cycle + 1) % 5000 == 0) begin
        $display("%s: %0d cycles, %0d reads, %0d checked, %0d collisions, %0d errors", Name,
                 cycle + 1, reads, checked, collisions, errors_o);
      end
    end

    // A read that meets a write of its word must not return plausible data
    if ((collisions >= 20) && (scrambled == 0)) begin
      $display("%s: TEST FAILED %0d colliding reads all returned old or new data", Name,
               collisions);
      errors_o++;
    end

    $display("%s: done, %0d reads, %0d checked, %0d of %0d collisions scrambled, %0d errors", Name,
             reads, checked, scrambled, collisions, errors_o);
    done_o = 1'b1;
  end

endmodule
