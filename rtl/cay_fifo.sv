// First-word fall-through FIFO

`include "cay_assert.svh"

module cay_fifo #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       push_i,
    input  logic [          Width-1:0] data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          Width-1:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(Depth - 1);

  logic [PtrWidth-1:0] write_ptr_d;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_d;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;
  logic [Depth-1:0][Width-1:0] entries;

  // Advance pointers and count
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;

    if (push_i) begin
      write_ptr_d = (write_ptr_q == LastEntry) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop_i) begin
      read_ptr_d = (read_ptr_q == LastEntry) ? '0 : read_ptr_q + 1'b1;
    end
    if (push_i && !pop_i) begin
      count_d = count_q + 1'b1;
    end else if (pop_i && !push_i) begin
      count_d = count_q - 1'b1;
    end

    // A push that meets a flush is dropped, so the FIFO is empty after every flush
    if (flush_i) begin
      write_ptr_d = '0;
      read_ptr_d  = '0;
      count_d     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
    end
  end

  // Store entries in flops
  for (genvar i = 0; i < Depth; i++) begin : gen_entry
    logic [Width-1:0] entry_q;

    always_ff @(posedge clk_i) begin
      if (push_i && (write_ptr_q == PtrWidth'(i))) begin
        entry_q <= data_i;
      end
    end

    assign entries[i] = entry_q;
  end

  assign data_o  = entries[read_ptr_q];
  assign full_o  = (count_q == CountWidth'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  `CAY_ASSERT_INIT(DepthValid, (Depth >= 2) && (Width >= 1))

  `CAY_ASSERT_KNOWN(ControlKnown, {flush_i, push_i, pop_i})
  `CAY_ASSERT(NoOverflow, (push_i && full_o) |-> pop_i)
  `CAY_ASSERT(NoUnderflow, pop_i |-> !empty_o)
  // The count check is constant when Depth is one less than a power of two
  if (Depth + 1 != 2 ** CountWidth) begin : gen_count_check
    `CAY_ASSERT(CountInRange, count_q <= CountWidth'(Depth))
  end

`ifndef SYNTHESIS
  localparam int unsigned SumWidth = CountWidth + 1;
  logic [SumWidth-1:0] ptr_sum;

  assign ptr_sum = SumWidth'(read_ptr_q) + SumWidth'(count_q);

  `CAY_ASSERT(
      PointersMatchCount,
      write_ptr_q == PtrWidth'((ptr_sum >= SumWidth'(Depth)) ? ptr_sum - SumWidth'(Depth) : ptr_sum))
`endif

  `CAY_COVER(FullSeen, full_o)
  `CAY_COVER(PushPopFull, push_i && pop_i && full_o)
  `CAY_COVER(FlushBusy, flush_i && !empty_o)

endmodule
