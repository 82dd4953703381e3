// Channel buffer proof properties

module cay_axi_buffer_props #(
    parameter int unsigned Width = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             enable_i,
    input logic             valid_i,
    input logic [Width-1:0] data_i,
    input logic             ready_i
);

  localparam int unsigned QueueWidth = Width;
  localparam logic [1:0] Full = 2'd2;

  `include "cay_queue_step.svh"

  logic             ready;
  logic             valid;
  logic [Width-1:0] data;

  cay_axi_buffer #(
      .Width(Width)
  ) u_buffer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(enable_i),
      .valid_i (valid_i),
      .ready_o (ready),
      .data_i  (data_i),
      .valid_o (valid),
      .ready_i (ready_i),
      .data_o  (data)
  );

  // Take the handshakes
  logic push;
  logic pop;

  assign push = valid_i && ready;
  assign pop  = valid && ready_i;

  // Model the buffer as a queue of the entries taken, in the order taken
  logic [      1:0][Width-1:0] queue_q;
  logic [      1:0][Width-1:0] queue_d;
  logic [      1:0]            count_q;
  logic [      1:0]            count_d;
  logic                        enable_q;
  logic                        stalled_q;
  logic [Width-1:0]            data_q;

  always_comb begin
    step_queue(queue_q, count_q, pop, push, data_i, queue_d, count_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q   <= '0;
      count_q   <= '0;
      enable_q  <= 1'b0;
      stalled_q <= 1'b0;
      data_q    <= '0;
    end else begin
      queue_q   <= queue_d;
      count_q   <= count_d;
      enable_q  <= enable_i;
      stalled_q <= valid && !ready_i;
      data_q    <= data;
    end
  end

  `include "cay_formal_reset.svh"

  // Check ready against the room at the start of the cycle
  ReadyFromRoom_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready == (enable_q && (count_q != Full)));

  // Check that every entry taken leaves once, in order
  ValidFromModel_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid == (count_q != '0));
  DataInOrder_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid || (data == queue_q[0]));

  // Check that a stalled entry is held
  DataHeld_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stalled_q || (valid && (data == data_q)));

  // Check the outputs in reset
  NoReadyInReset_P :
  assert property (@(posedge clk_i) rst_ni || !ready);
  NoValidInReset_P :
  assert property (@(posedge clk_i) rst_ni || !valid);

`ifndef FORMAL
  FullWhilePopped_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (count_q == Full) && pop && valid_i);
`endif

endmodule
