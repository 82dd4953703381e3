// SRAM checker scoreboard

package cay_sram_check_pkg;

  class cay_sram_scoreboard #(
      int unsigned Words = 128,
      int unsigned Width = 64,
      int unsigned PoolSize = 48
  );
    localparam int unsigned AddrWidth = $clog2(Words);

    string name;
    int errors;
    int checked;
    logic [Width-1:0] model[Words];
    bit written[Words];
    logic [AddrWidth-1:0] pool[PoolSize];
    logic [Width-1:0] first_value;
    int distinct;

    function new(string checker_name);
      name = checker_name;
      errors = 0;
      checked = 0;
      distinct = 0;
    endfunction

    function logic [Width-1:0] random_word();
      logic [Width-1:0] value = '0;
      for (int i = 0; i < (Width + 31) / 32; i++) begin
        value = (value << 32) | Width'($urandom);
      end
      return value;
    endfunction

    // Draw from the pool or from the whole array, as the caller chose
    function logic [AddrWidth-1:0] random_addr(bit from_pool);
      if (from_pool) begin
        return pool[$urandom_range(PoolSize-1)];
      end
      return AddrWidth'($urandom_range(Words - 1));
    endfunction

    // Place pool entries at both edges of each tile
    function void pool_edges(int first, int last, int unsigned tile);
      for (int i = first; i < last; i++) begin
        pool[i] = AddrWidth'((((i / 2) * tile) + (i % 2) * (tile - 1)) % Words);
      end
    endfunction

    function void pool_random(int first);
      for (int i = first; i < PoolSize; i++) begin
        pool[i] = AddrWidth'($urandom_range(Words - 1));
      end
    endfunction

    // Collect reads of unwritten words
    function void note_initial(int index, logic [Width-1:0] rdata);
      if (index == 0) first_value = rdata;
      else if (rdata != first_value) distinct++;
    endfunction

    function void check_initial(int reads);
      if (distinct == 0) begin
        $display("%s: TEST FAILED initial contents are all %h", name, first_value);
        errors++;
      end else begin
        $display("%s: initial contents random, %0d of %0d reads differ from the first", name,
                 distinct, reads - 1);
      end
    endfunction

    function void write(logic [AddrWidth-1:0] addr, logic [Width-1:0] data);
      model[addr]   = data;
      written[addr] = 1'b1;
    endfunction

    // Compare a read of a written word
    function void check_read(logic [AddrWidth-1:0] addr, logic [Width-1:0] rdata);
      if (!written[addr]) return;
      checked++;
      if (rdata !== model[addr]) begin
        errors++;
        if (errors < 10) begin
          $display("%s: TEST FAILED read %h gave %h, expected %h", name, addr, rdata, model[addr]);
        end
      end
    endfunction

  endclass

endpackage
