// One-read one-write SRAM

`include "cay_assert.svh"

module cay_sram_1r1w #(
    parameter int unsigned Words = 128,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(Words)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i
);

  cay_sram_array #(
      .Words     (Words),
      .Width     (Width),
      .SinglePort(1'b0)
  ) u_array (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i)
  );

  // Check from the first edge, because no reset reaches a RAM
  `CAY_ASSERT_KNOWN(EnablesKnown, {re_i, we_i}, clk_i, 1'b1)
  `CAY_ASSERT(ReadKnown, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `CAY_ASSERT(WriteKnown, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)

endmodule
