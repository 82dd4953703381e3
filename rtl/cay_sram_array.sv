// SRAM array

`include "cay_assert.svh"

module cay_sram_array #(
    parameter int unsigned Words      = 128,
    parameter int unsigned Width      = 64,
    parameter bit          SinglePort = 1'b0
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(Words)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    // A single-port array takes both its read and its write address on raddr_i
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [$clog2(Words)-1:0] waddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [        Width-1:0] wdata_i
);

  localparam int unsigned AddrWidth = $clog2(Words);
`ifdef CAY_USE_MACROS
  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacros = (Words * Width) > FlopBitsMax;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : gen_macros
    // Name the macro geometries
    localparam int unsigned RegfileWords = 128;
    localparam int unsigned RegfileWidth = 64;
    localparam int unsigned WideRamWords = 256;
    localparam int unsigned ShortRamWords = 64;
    localparam int unsigned WideRamWidth = 256;
    localparam int unsigned NarrowRamWords = 2048;
    localparam int unsigned NarrowRamWidth = 39;

    // Take 256-bit wide macros for wide words, 64 words deep below 256 words
    localparam bit WideWords = SinglePort && ((Width % WideRamWidth) == 0);
    localparam bit WideMacro = WideWords && ((Words % WideRamWords) == 0);
    localparam bit ShortMacro = WideWords && !WideMacro && ((Words % ShortRamWords) == 0);
    localparam int unsigned MacroWords = !SinglePort ? RegfileWords : WideMacro ? WideRamWords
        : ShortMacro ? ShortRamWords : NarrowRamWords;
    localparam int unsigned MacroWidth = !SinglePort ? RegfileWidth
        : (WideMacro || ShortMacro) ? WideRamWidth : NarrowRamWidth;
    localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
    localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [RowWidth-1:0] read_row;
    // A single-port array has no write address of its own
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [RowWidth-1:0] write_row;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RowWidth-1:0] read_row_q;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [Rows-1:0][PaddedWidth-1:0] row_rdata;
    logic [PaddedWidth-1:0] rdata_padded;

    // Split both addresses into row and macro word
    if (Rows > 1) begin : gen_rows
      assign read_row = raddr_i[AddrWidth-1-:RowWidth];
      assign write_row = waddr_i[AddrWidth-1-:RowWidth];
      assign macro_raddr = raddr_i[MacroAddrWidth-1:0];
      assign macro_waddr = waddr_i[MacroAddrWidth-1:0];
    end else begin : gen_one_row
      assign read_row = '0;
      assign write_row = '0;
      assign macro_raddr = MacroAddrWidth'(raddr_i);
      assign macro_waddr = MacroAddrWidth'(waddr_i);
    end

    assign wdata_padded = PaddedWidth'(wdata_i);

    // Remember the row of the last read for the output mux
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    // Tile the macros
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_re;
      logic row_we;

      // Enable a single-port row for reads and writes alike
      if (SinglePort) begin : gen_one_port
        assign row_re = (re_i || we_i) && (read_row == RowWidth'(r));
        assign row_we = row_re && we_i;
      end else begin : gen_two_port
        assign row_re = re_i && (read_row == RowWidth'(r));
        assign row_we = we_i && (write_row == RowWidth'(r));
      end

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (!SinglePort) begin : gen_regfile
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else if (WideMacro) begin : gen_wide
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_re),
              .we_in  (row_we),
              .addr_in(macro_raddr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (ShortMacro) begin : gen_short
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_re),
              .we_in  (row_we),
              .addr_in(macro_raddr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : gen_narrow
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_re),
              .we_in  (row_we),
              .addr_in(macro_raddr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Select the read row
    assign rdata_padded = row_rdata[read_row_q];
    assign rdata_o = rdata_padded[Width-1:0];

  end else begin : gen_flops
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] read_scramble;
    logic [Width-1:0] write_scramble;

`ifndef SYNTHESIS
    // Store every word XOR an address pattern. Verilator starts all words of an
    // array at one random value, and this makes unwritten words differ.
    function automatic logic [Width-1:0] pattern(input logic [AddrWidth-1:0] addr);
      logic [63:0] mix;
      mix = (64'(addr) + 64'd1) * 64'h9e37_79b9_7f4a_7c15;
      return Width'({((Width + 63) / 64) {mix ^ (mix >> 29)}});
    endfunction

    assign read_scramble  = pattern(raddr_i);
    assign write_scramble = pattern(waddr_i);
`else
    assign read_scramble  = '0;
    assign write_scramble = '0;
`endif

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i ^ write_scramble;
      end
    end

    // Leave the read data undefined after a single-port write and after a read
    // of the word being written, so that a design relying on it fails in
    // simulation
    always_ff @(posedge clk_i) begin
      if (we_i && (SinglePort || (re_i && (waddr_i == raddr_i)))) begin
        rdata_o <= 'x;
      end else if (re_i) begin
        rdata_o <= mem_q[raddr_i] ^ read_scramble;
      end
    end
  end

  `CAY_ASSERT_INIT(SizeValid, (Words >= 2) && (Width >= 1))

  // Check from the first edge, because no reset reaches a RAM
  `CAY_ASSERT(OnePortAccess, !(SinglePort && re_i && we_i), clk_i, 1'b1)

endmodule
