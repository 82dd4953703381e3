// FIFO proof properties

module cay_fifo_props #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             push_i,
    input logic [Width-1:0] data_i,
    input logic             pop_i,
    input logic             track_i,
    input logic [Width-1:0] mark_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  full;
  logic                  empty;
  logic [     Width-1:0] data_out;
  logic [CountWidth-1:0] count;

  cay_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data_out),
      .empty_o(empty),
      .count_o(count)
  );

  // Count pushes minus pops
  logic [CountWidth-1:0] model_count;

  cay_formal_count #(
      .Width(CountWidth)
  ) u_model_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .up_i   (push_i),
      .down_i (pop_i),
      .count_o(model_count)
  );

  // Follow one marked entry through the FIFO
  logic                  tracking_q;
  logic [CountWidth-1:0] ahead_q;
  logic                  mark_push;
  logic                  mark_pop;

  assign mark_push = push_i && track_i && !tracking_q && !flush_i;
  assign mark_pop  = pop_i && tracking_q && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (flush_i || mark_pop) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (mark_push) begin
      tracking_q <= 1'b1;
      ahead_q    <= pop_i ? count - 1'b1 : count;
    end else if (tracking_q && pop_i) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  `include "cay_formal_reset.svh"

  // Check the count and flags
  CountMatches_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == model_count);
  FullMatches_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full == (count == CountWidth'(Depth)));
  EmptyMatches_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty == (count == '0));

  // Check the marked entry
  MarkInside_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tracking_q || (ahead_q < count));
  MarkInOrder_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mark_pop || (data_out == mark_i));
  NoOtherCopy_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pop_i && !mark_pop) || (data_out != mark_i));

`ifdef FORMAL

  // Remember the last mark value. The register has no reset, so MarkConstant_M skips the first
  // cycle through first_q of the reset include.
  logic [Width-1:0] mark_q;

  always_ff @(posedge clk_i) begin
    mark_q <= mark_i;
  end

  // Drive the FIFO legally, with the mark value on the marked push only
  MarkConstant_M :
  assume property (@(posedge clk_i) first_q || (mark_i == mark_q));
  NoUnderflow_M :
  assume property (@(posedge clk_i) !pop_i || !empty);
  NoOverflow_M :
  assume property (@(posedge clk_i) !(push_i && full) || pop_i);
  MarkOnlyOnce_M :
  assume property (@(posedge clk_i) !push_i || ((data_i == mark_i) == mark_push));

  // Check flush one cycle later
  logic last_flush;

  cay_delay_line #(
      .Width(1),
      .Depth(1)
  ) u_last_flush (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(flush_i),
      .data_o(last_flush)
  );

  FlushEmpties_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !last_flush || empty);

`else

  // Check the stimulus
  MarkConstant_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) $stable(mark_i));
  NoUnderflow_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty);
  NoOverflow_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) push_i && full |-> pop_i);
  MarkOnlyOnce_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      push_i |-> ((data_i == mark_i) == mark_push));

  FlushEmpties_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> empty);

  MarkPopped_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mark_pop && full);

`endif

endmodule
