// Single-port SRAM

`include "cay_assert.svh"

module cay_sram_sp #(
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     ce_i,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Words);
`ifdef CAY_USE_MACROS
  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacros = (Words * Width) > FlopBitsMax;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : gen_macros
    localparam bit WideMacro = ((Words % 256) == 0) && ((Width % 256) == 0);
    localparam int unsigned MacroWords = WideMacro ? 256 : 2048;
    localparam int unsigned MacroWidth = WideMacro ? 256 : 39;
    localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
    localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] row_q;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [Rows-1:0][PaddedWidth-1:0] row_rdata;
    logic [PaddedWidth-1:0] rdata_padded;

    // Split the address into row and macro word
    if (Rows > 1) begin : gen_rows
      assign row = addr_i[AddrWidth-1-:RowWidth];
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
    end else begin : gen_one_row
      assign row = '0;
      assign macro_addr = MacroAddrWidth'(addr_i);
    end

    assign wdata_padded = PaddedWidth'(wdata_i);

    // Remember the row of the last read for the output mux
    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) begin
        row_q <= row;
      end
    end

    // Tile the macros
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_ce;

      assign row_ce = ce_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (WideMacro) begin : gen_wide
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : gen_narrow
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Select the read row
    assign rdata_padded = row_rdata[row_q];
    assign rdata_o = rdata_padded[Width-1:0];

  end else begin : gen_flops
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] scramble;

`ifndef SYNTHESIS
    // Store every word XOR an address pattern. Verilator starts all words of an
    // array at one random value, and this makes unwritten words differ.
    function automatic logic [Width-1:0] pattern(input logic [AddrWidth-1:0] addr);
      logic [63:0] mix;
      mix = (64'(addr) + 64'd1) * 64'h9e37_79b9_7f4a_7c15;
      return Width'({((Width + 63) / 64) {mix ^ (mix >> 29)}});
    endfunction

    assign scramble = pattern(addr_i);
`else
    assign scramble = '0;
`endif

    // Leave the read data undefined on a write, as the macros do
    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i ^ scramble;
          rdata_o <= 'x;
        end else begin
          rdata_o <= mem_q[addr_i] ^ scramble;
        end
      end
    end
  end

  `CAY_ASSERT_INIT(SizeValid, (Words >= 2) && (Width >= 1))

  // Check from the first edge, because no reset reaches a RAM. The controller
  // must hold ce_i low from time zero.
  `CAY_ASSERT_KNOWN(CeKnown, ce_i, clk_i, 1'b1)
  `CAY_ASSERT(AccessKnown, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
