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
    if ($urandom_range(1) == 0) begin
      return pool[$urandom_range(PoolSize-1)];
    end
    return AddrWidth'($urandom_range(Words - 1));
  endfunction

  initial begin
    int cycles;
    int reads;
    int checked;
    int distinct;
    logic [Width-1:0] first_value;
    logic [Width-1:0] held;
    bit held_valid;

    done_o = 1'b0;
    errors_o = 0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

    // Pick addresses at tile edges and a few at random
    pool[0] = '0;
    pool[1] = AddrWidth'(Words - 1);
    for (int i = 2; i < PoolSize; i++) begin
      if (i < 16) begin
        pool[i] = AddrWidth'((((i / 2) * 256) + (i % 2) * 255) % Words);
      end else if (i < 32) begin
        pool[i] = AddrWidth'((((i / 2) * 2048) + (i % 2) * 2047) % Words);
      end else begin
        pool[i] = AddrWidth'($urandom_range(Words - 1));
      end
    end

    // Read unwritten words to see the random initial contents
    distinct = 0;
    for (int i = 0; i < 32; i++) begin
      @(negedge clk_i);
      ce   = 1'b1;
      we   = 1'b0;
      addr = AddrWidth'((i * Words) / 32);
      @(negedge clk_i);
      ce = 1'b0;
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

    // Random traffic, checking every read and the hold of rdata on idle cycles
    reads = 0;
    checked = 0;
    held_valid = 1'b0;
    held = '0;
    for (int cycle = 0; cycle <= cycles; cycle++) begin
      int unsigned op;

      @(negedge clk_i);

      // Check the access of the last edge
      if (ce && we) begin
        model[addr] = wdata;
        written[addr] = 1'b1;
        held_valid = 1'b0;
      end else if (ce) begin
        reads++;
        if (written[addr]) begin
          checked++;
          if (rdata !== model[addr]) begin
            errors_o++;
            if (errors_o < 10) begin
              $display("%s: TEST FAILED read %h gave %h, expected %h", Name, addr, rdata,
                       model[addr]);
            end
          end
        end
        held = rdata;
        held_valid = 1'b1;
      end else if (held_valid && (rdata !== held)) begin
        errors_o++;
        if (errors_o < 10) begin
          $display("%s: TEST FAILED rdata changed on an idle cycle", Name);
        end
      end

      // Drive the next access
      op = $urandom_range(9);
      ce = (op < 8) && (cycle < cycles);
      we = op < 4;
      addr = random_addr();
      wdata = random_word();

      if ((cycle + 1) % 5000 == 0) begin
        $display("%s: %0d cycles, %0d reads, %0d checked, %0d errors", Name, cycle + 1, reads,
                 checked, errors_o);
      end
    end

    $display("%s: done, %0d reads, %0d checked, %0d errors", Name, reads, checked, errors_o);
    done_o = 1'b1;
  end

endmodule
