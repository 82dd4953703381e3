// Model up-down counter

`include "cay_assert.svh"

module cay_formal_count #(
    parameter int unsigned Width = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             up_i,
    input  logic             down_i,
    output logic [Width-1:0] count_o
);

  logic [Width-1:0] count_q;

  // Step on up or down alone, and hold when both come together
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (up_i && !down_i) begin
      count_q <= count_q + 1'b1;
    end else if (down_i && !up_i) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign count_o = count_q;

  `CAY_ASSERT_INIT(WidthValid, Width >= 1)

endmodule
