// FIFO checker

module cay_wrappers_fifo_check #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 8,
    parameter string Name = "fifo"
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic rst_n;
  logic flush;
  logic push;
  logic [Width-1:0] wdata;
  logic full;
  logic pop;
  logic [Width-1:0] rdata;
  logic empty;
  logic [CountWidth-1:0] count;

  cay_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(flush),
      .push_i (push),
      .data_i (wdata),
      .full_o (full),
      .pop_i  (pop),
      .data_o (rdata),
      .empty_o(empty),
      .count_o(count)
  );

  logic [Width-1:0] model[$];

  task automatic check_outputs(input string where);
    if ((empty !== (model.size() == 0)) || (full !== (model.size() == Depth)) ||
        (count !== CountWidth'(model.size())) ||
        ((model.size() != 0) && (rdata !== model[0]))) begin
      errors_o++;
      if (errors_o < 10) begin
        $display("%s: TEST FAILED %s: count %0d empty %b full %b data %h, model holds %0d", Name,
                 where, count, empty, full, rdata, model.size());
      end
    end
  endtask

  initial begin
    int cycles;
    int pushes;
    int resets;
    int fulls;
    int push_percent;
    int pop_percent;

    done_o = 1'b0;
    errors_o = 0;
    rst_n = 1'b1;
    flush = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    wdata = '0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

    // Reset at the start
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    check_outputs("after reset");

    pushes = 0;
    resets = 0;
    fulls  = 0;
    for (int cycle = 0; cycle <= cycles; cycle++) begin
      // Alternate between filling and draining phases
      if ((cycle / 500) % 2 == 0) begin
        push_percent = 70;
        pop_percent  = 35;
      end else begin
        push_percent = 35;
        pop_percent  = 70;
      end

      // Drive the next request, including the first cycle after a reset
      pop   = !empty && ($urandom_range(99) < pop_percent);
      push  = (!full || pop) && ($urandom_range(99) < push_percent);
      flush = ($urandom_range(299) == 0);
      wdata = Width'($urandom);
      if (full) fulls++;

      // Reset alone in the middle of traffic, asserted between edges
      if ((cycle > 0) && ($urandom_range(1999) == 0)) begin
        resets++;
        #2;
        rst_n = 1'b0;
        push  = 1'b0;
        pop   = 1'b0;
        flush = 1'b0;
        model.delete();
        @(negedge clk_i);
        check_outputs("in reset");
        @(negedge clk_i);
        rst_n = 1'b1;
        check_outputs("after reset");
        continue;
      end

      @(negedge clk_i);

      // Apply the last edge to the model
      if (flush) begin
        model.delete();
      end else begin
        if (pop) void'(model.pop_front());
        if (push) begin
          model.push_back(wdata);
          pushes++;
        end
      end
      check_outputs("after edge");
      push  = 1'b0;
      pop   = 1'b0;
      flush = 1'b0;
    end

    $display("%s: done, %0d pushes, %0d cycles full, %0d resets, %0d errors", Name, pushes, fulls,
             resets, errors_o);
    done_o = 1'b1;
  end

endmodule
