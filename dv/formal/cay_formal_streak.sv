// Model streak counter

`include "cay_assert.svh"

module cay_formal_streak #(
    parameter int unsigned Width = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             active_i,
    output logic [Width-1:0] cycles_o
);

  logic [Width-1:0] cycles_q;

  // Count cycles in a row with active_i high, and stop at all ones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else if (!active_i) begin
      cycles_q <= '0;
    end else if (cycles_q != '1) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  assign cycles_o = cycles_q;

  `CAY_ASSERT_INIT(WidthValid, Width >= 1)

endmodule
