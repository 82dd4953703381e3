// Synthesized netlist in place of the top

module cay_acl
  import cay_acl_pkg::*;
#(
    parameter bit          SrcTrieEn   = 1'b1,
    parameter bit          PortRangeEn = 1'b1,
    parameter bit          CountersEn  = 1'b1,
    parameter int unsigned TrieWords   = StageWords,
    parameter int unsigned TrieResults = ResultEntries,
    parameter int unsigned Banks       = BankCount,
    parameter int unsigned BankRules   = BankEntries
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               test_en_i,
    input  logic               key_valid_i,
    output logic               key_ready_o,
    input  cay_key_t           key_i,
    output logic               result_valid_o,
    input  logic               result_ready_i,
    output cay_result_t        result_o,
    input  logic               s_axi_awvalid_i,
    output logic               s_axi_awready_o,
    input  logic        [11:0] s_axi_awaddr_i,
    input  logic        [ 2:0] s_axi_awprot_i,
    input  logic               s_axi_wvalid_i,
    output logic               s_axi_wready_o,
    input  logic        [31:0] s_axi_wdata_i,
    input  logic        [ 3:0] s_axi_wstrb_i,
    output logic               s_axi_bvalid_o,
    input  logic               s_axi_bready_i,
    output logic        [ 1:0] s_axi_bresp_o,
    input  logic               s_axi_arvalid_i,
    output logic               s_axi_arready_o,
    input  logic        [11:0] s_axi_araddr_i,
    input  logic        [ 2:0] s_axi_arprot_i,
    output logic               s_axi_rvalid_o,
    input  logic               s_axi_rready_i,
    output logic        [31:0] s_axi_rdata_o,
    output logic        [ 1:0] s_axi_rresp_o,
    output logic               irq_o
);

  localparam bit SameBuild = (SrcTrieEn == (cay_acl_netlist_pkg::SrcTrieEn != 0))
      && (PortRangeEn == (cay_acl_netlist_pkg::PortRangeEn != 0))
      && (CountersEn == (cay_acl_netlist_pkg::CountersEn != 0))
      && (TrieWords == cay_acl_netlist_pkg::TrieWords)
      && (TrieResults == cay_acl_netlist_pkg::TrieResults)
      && (Banks == cay_acl_netlist_pkg::Banks) && (BankRules == cay_acl_netlist_pkg::BankRules);

  // Refuse a testbench of another build, because it would check the netlist
  // against the wrong reference
  initial begin
    if (!SameBuild) begin
      $display(
          "testbench: SrcTrieEn %0d PortRangeEn %0d CountersEn %0d TrieWords %0d TrieResults %0d Banks %0d BankRules %0d",
          SrcTrieEn, PortRangeEn, CountersEn, TrieWords, TrieResults, Banks, BankRules);
      $display(
          "netlist:   SrcTrieEn %0d PortRangeEn %0d CountersEn %0d TrieWords %0d TrieResults %0d Banks %0d BankRules %0d",
          cay_acl_netlist_pkg::SrcTrieEn, cay_acl_netlist_pkg::PortRangeEn,
          cay_acl_netlist_pkg::CountersEn, cay_acl_netlist_pkg::TrieWords,
          cay_acl_netlist_pkg::TrieResults, cay_acl_netlist_pkg::Banks,
          cay_acl_netlist_pkg::BankRules);
      $fatal(1, "%m: the testbench and the netlist are of different builds");
    end
    $display("gate-level netlist: %0d bank(s) of %0d rules, %0d trie words, %0d results", Banks,
             BankRules, TrieWords, TrieResults);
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
