// Two-entry channel buffer

`include "cay_assert.svh"

module cay_axi_buffer #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic             valid_i,
    output logic             ready_o,
    input  logic [Width-1:0] data_i,

    output logic             valid_o,
    input  logic             ready_i,
    output logic [Width-1:0] data_o
);

  logic             push;
  logic             pop;
  logic             head_free;
  logic             head_load;
  logic             spare_load;
  logic             head_valid_d;
  logic             head_valid_q;
  logic             spare_valid_d;
  logic             spare_valid_q;
  logic             ready_q;
  logic [Width-1:0] head_q;
  logic [Width-1:0] spare_q;

  assign push = valid_i && ready_q;
  assign pop = head_valid_q && ready_i;

  // Refill the head from the spare before the input, so entries leave in order
  assign head_free = !head_valid_q || pop;
  assign head_load = head_free && (spare_valid_q || push);
  assign spare_load = !head_free && push;
  assign head_valid_d = !head_free || spare_valid_q || push;
  assign spare_valid_d = !head_free && (spare_valid_q || push);

  // Register ready from the next occupancy, so it never depends on ready_i in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      head_valid_q  <= head_valid_d;
      spare_valid_q <= spare_valid_d;
      ready_q       <= enable_i && !spare_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= spare_valid_q ? spare_q : data_i;
    end
    if (spare_load) begin
      spare_q <= data_i;
    end
  end

  assign ready_o = ready_q;
  assign valid_o = head_valid_q;
  assign data_o  = head_q;

  `CAY_ASSERT_KNOWN(ControlKnown_A, {enable_i, valid_i, ready_i})
  `CAY_ASSERT(NoOverflow_A, push |-> !spare_valid_q)
  `CAY_ASSERT(SpareBehindHead_A, spare_valid_q |-> head_valid_q)
  `CAY_ASSERT(ReadyFromRoom_A, $past(rst_ni) |-> ready_o == ($past(enable_i) && !spare_valid_q))
  `CAY_ASSERT(OutputHeld_A, valid_o && !ready_i |=> valid_o && $stable(data_o))

endmodule
