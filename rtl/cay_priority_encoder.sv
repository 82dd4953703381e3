// Lowest-index priority encoder

`include "cay_assert.svh"

module cay_priority_encoder #(
    parameter int unsigned Width      = 128,
    parameter int unsigned IndexWidth = $clog2(Width)
) (
    input  logic [     Width-1:0] request_i,
    output logic                  found_o,
    output logic [IndexWidth-1:0] index_o
);

  // Reduce pairs level by level, the lower half winning
  for (genvar l = 0; l <= IndexWidth; l++) begin : gen_level
    localparam int unsigned Nodes = Width >> l;

    logic [Nodes-1:0]                 any;
    logic [Nodes-1:0][IndexWidth-1:0] index;

    if (l == 0) begin : gen_leaf
      assign any   = request_i;
      assign index = '0;
    end else begin : gen_node
      localparam logic [IndexWidth-1:0] UpperBit = 1 << (l - 1);

      for (genvar n = 0; n < Nodes; n++) begin : gen_pair
        assign any[n] = gen_level[l-1].any[2*n] | gen_level[l-1].any[2*n+1];
        assign index[n] = gen_level[l-1].any[2*n]
                        ? gen_level[l-1].index[2*n]
                        : gen_level[l-1].index[2*n+1] | UpperBit;
      end
    end
  end

  assign found_o = gen_level[IndexWidth].any[0];
  assign index_o = gen_level[IndexWidth].index[0];

  `CAY_ASSERT_INIT(WidthPowerOfTwo_A, (Width >= 2) && (Width == (1 << IndexWidth)))

endmodule
