// Synthesized netlist in place of the top

module cay_acl
  import cay_acl_pkg::*;
#(
    parameter bit          SrcTrieEn   = 1'b0,
    parameter bit          PortRangeEn = 1'b0,
    parameter bit          CountersEn  = 1'b0,
    parameter int unsigned TrieWords   = StageWords,
    parameter int unsigned TrieResults = ResultEntries,
    parameter int unsigned Banks       = BankCount,
    parameter int unsigned BankRules   = BankEntries
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        test_en_i,
    input  logic        key_valid_i,
    output logic        key_ready_o,
    input  cay_key_t    key_i,
    output logic        result_valid_o,
    input  logic        result_ready_i,
    output cay_result_t result_o,
    input  logic        s_axi_awvalid_i,
    output logic        s_axi_awready_o,
    input  logic [11:0] s_axi_awaddr_i,
    input  logic [ 2:0] s_axi_awprot_i,
    input  logic        s_axi_wvalid_i,
    output logic        s_axi_wready_o,
    input  logic [31:0] s_axi_wdata_i,
    input  logic [ 3:0] s_axi_wstrb_i,
    output logic        s_axi_bvalid_o,
    input  logic        s_axi_bready_i,
    output logic [ 1:0] s_axi_bresp_o,
    input  logic        s_axi_arvalid_i,
    output logic        s_axi_arready_o,
    input  logic [11:0] s_axi_araddr_i,
    input  logic [ 2:0] s_axi_arprot_i,
    output logic        s_axi_rvalid_o,
    input  logic        s_axi_rready_i,
    output logic [31:0] s_axi_rdata_o,
    output logic [ 1:0] s_axi_rresp_o,
    output logic        irq_o
);

  // The netlist is the smallest build, so a testbench of another build
  // would check it against the wrong reference
  initial begin
    if (SrcTrieEn || PortRangeEn || CountersEn) begin
      $fatal(1, "%m: the gate-level netlist has no source trie, ranges or counters");
    end
  end

  cay_acl_netlist u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (test_en_i),
      .key_valid_i    (key_valid_i),
      .key_ready_o    (key_ready_o),
      .key_i          (key_i),
      .result_valid_o (result_valid_o),
      .result_ready_i (result_ready_i),
      .result_o       (result_o),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awprot_i (s_axi_awprot_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .irq_o          (irq_o)
  );

endmodule
