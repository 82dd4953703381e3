// One-port fakeram model

`include "cay_assert.svh"

module cay_fakeram_model #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 256
) (
    input  logic                     clk_i,
    input  logic                     ce_i,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Words);

  logic [Width-1:0] mem_q[Words];
  logic [Width-1:0] rdata_q;

  // Store every word XOR an address pattern. Verilator starts all words of an
  // array at one random value, and this makes unwritten words differ.
  function automatic logic [Width-1:0] pattern(input logic [AddrWidth-1:0] addr);
    logic [63:0] mix;
    mix = (64'(addr) + 64'd1) * 64'h9e37_79b9_7f4a_7c15;
    return Width'({((Width + 63) / 64) {mix ^ (mix >> 29)}});
  endfunction

  // Model a write as leaving the read data undefined and an idle cycle as
  // holding it. The Liberty view gives no function for either case.
  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i ^ pattern(addr_i);
        rdata_q <= 'x;
      end else begin
        rdata_q <= mem_q[addr_i] ^ pattern(addr_i);
      end
    end
  end

  assign rdata_o = rdata_q;

  `CAY_ASSERT_INIT(SizeValid, (Words >= 2) && (Width >= 1))

  // Check from the first edge, because no reset reaches a macro
  `CAY_ASSERT_KNOWN(CeKnown, ce_i, clk_i, 1'b1)
  `CAY_ASSERT(ControlKnown, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
