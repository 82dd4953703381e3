// Delay line checker

module cay_wrappers_delay_check #(
    parameter int unsigned Depth = 1,
    parameter int unsigned Width = 16,
    parameter string Name = "delay"
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic rst_n;
  logic [Width-1:0] data_in;
  logic [Width-1:0] data_out;

  cay_delay_line #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i(data_in),
      .data_o(data_out)
  );

  logic [Width-1:0] captured[$];

  task automatic check_output(input string where);
    logic [Width-1:0] expected;

    if (Depth == 0) expected = data_in;
    else if (captured.size() >= int'(Depth)) expected = captured[captured.size()-Depth];
    else expected = '0;
    if (data_out !== expected) begin
      errors_o++;
      if (errors_o < 10) begin
        $display("%s: TEST FAILED %s: data %h, expected %h", Name, where, data_out, expected);
      end
    end
  endtask

  initial begin
    int cycles;
    int resets;

    done_o = 1'b0;
    errors_o = 0;
    rst_n = 1'b1;
    data_in = '0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk_i);
    rst_n  = 1'b1;

    resets = 0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      data_in = Width'($urandom);
      #1 check_output("combinational");

      // Reset alone in the middle of traffic
      if ($urandom_range(999) == 0) begin
        resets++;
        #1 rst_n = 1'b0;
        captured.delete();
        #1 check_output("in reset");
        @(negedge clk_i);
        rst_n = 1'b1;
        continue;
      end

      @(negedge clk_i);
      captured.push_back(data_in);
      if (captured.size() > Depth + 1) void'(captured.pop_front());
      check_output("after edge");
    end

    $display("%s: done, %0d resets, %0d errors", Name, resets, errors_o);
    done_o = 1'b1;
  end

endmodule
