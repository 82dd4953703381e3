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
  logic [CountWidth-1:0] model_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else if (flush_i) begin
      model_count_q <= '0;
    end else if (push_i && !pop_i) begin
      model_count_q <= model_count_q + 1'b1;
    end else if (pop_i && !push_i) begin
      model_count_q <= model_count_q - 1'b1;
    end
  end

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

`ifdef FORMAL

  // Start in reset
  logic first_q = 1'b1;
  logic [Width-1:0] mark_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    mark_q  <= mark_i;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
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

  CountMatches_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == model_count_q);
  FullMatches_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full == (count == CountWidth'(Depth)));
  EmptyMatches_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty == (count == '0));
  MarkInside_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tracking_q || (ahead_q < count));
  MarkInOrder_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mark_pop || (data_out == mark_i));
  NoOtherCopy_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pop_i && !mark_pop) || (data_out != mark_i));

  // Check flush one cycle later
  logic flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i;
    end
  end

  FlushEmpties_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_q || empty);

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

  CountMatches_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == model_count_q);
  FullMatches_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full == (count == CountWidth'(Depth)));
  EmptyMatches_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty == (count == '0));
  MarkInside_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> ahead_q < count);
  MarkInOrder_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_pop |-> data_out == mark_i);
  NoOtherCopy_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i && !mark_pop |-> data_out != mark_i);
  FlushEmpties_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> empty);

  MarkPopped_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mark_pop && full);

`endif

endmodule
