// Single-port SRAM

`include "cay_assert.svh"

module cay_sram_sp #(
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     ce_i,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  logic read;
  logic write;

  // Split the access into a read or a write on one address
  assign read  = ce_i && !we_i;
  assign write = ce_i && we_i;

  cay_sram_array #(
      .Words     (Words),
      .Width     (Width),
      .SinglePort(1'b1)
  ) u_array (
      .clk_i  (clk_i),
      .re_i   (read),
      .raddr_i(addr_i),
      .rdata_o(rdata_o),
      .we_i   (write),
      .waddr_i(addr_i),
      .wdata_i(wdata_i)
  );

  // Check from the first edge, because no reset reaches a RAM. The controller
  // must hold ce_i low from time zero.
  `CAY_ASSERT_KNOWN(CeKnown, ce_i, clk_i, 1'b1)
  `CAY_ASSERT(AccessKnown, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
