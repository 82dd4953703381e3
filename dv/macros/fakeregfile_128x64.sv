// ASAP7 fakeregfile_128x64 simulation model

`include "cay_assert.svh"

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_q[128];

  // Store every word XOR an address pattern. Verilator starts all words of an
  // array at one random value, and this makes unwritten words differ.
  function automatic logic [63:0] pattern(input logic [6:0] addr);
    logic [63:0] mix;
    mix = (64'(addr) + 64'd1) * 64'h9e37_79b9_7f4a_7c15;
    return mix ^ (mix >> 29);
  endfunction

  // Write masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) |
          ((wdata_in ^ pattern(waddr_in)) & wmask_in);
    end
  end

  // Return undefined data for a read of the word being written. The collision
  // is detected only when rclk and wclk are the same clock.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem_q[raddr_in] ^ pattern(raddr_in);
      end
    end
  end

  `CAY_ASSERT_KNOWN(RenKnown, ren_in, rclk, 1'b1)
  `CAY_ASSERT_KNOWN(WenKnown, wen_in, wclk, 1'b1)
  `CAY_ASSERT(ReadAddrKnown, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)
  `CAY_ASSERT(WriteAddrKnown, wen_in |-> !$isunknown({waddr_in, wmask_in}), wclk, 1'b1)

endmodule
