// ASAP7 fakeram7_64x256 simulation model

`include "cay_assert.svh"

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem_q[64];

  // Store every word XOR an address pattern. Verilator starts all words of an
  // array at one random value, and this makes unwritten words differ.
  function automatic logic [255:0] pattern(input logic [5:0] addr);
    logic [63:0] mix;
    mix = (64'(addr) + 64'd1) * 64'h9e37_79b9_7f4a_7c15;
    return 256'({4{mix ^ (mix >> 29)}});
  endfunction

  // Model a write as leaving rd_out undefined and an idle cycle as holding it.
  // The Liberty view gives no function for either case.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in ^ pattern(addr_in);
        rd_out <= 'x;
      end else begin
        rd_out <= mem_q[addr_in] ^ pattern(addr_in);
      end
    end
  end

  `CAY_ASSERT_KNOWN(CeKnown, ce_in, clk, 1'b1)
  `CAY_ASSERT(ControlKnown, ce_in |-> !$isunknown({we_in, addr_in}), clk, 1'b1)

endmodule
