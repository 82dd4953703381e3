// Proof start in reset

// Include this inside a property wrapper that has clk_i and rst_ni. Every proof starts with
// reset asserted in its first cycle and leaves reset free after that. A wrapper can read first_q
// to exempt the first cycle from an assumption on a register without reset.
`ifdef FORMAL
logic first_q = 1'b1;

always_ff @(posedge clk_i) begin
  first_q <= 1'b0;
end

always_comb begin
  if (first_q) assume (!rst_ni);
end
`endif
