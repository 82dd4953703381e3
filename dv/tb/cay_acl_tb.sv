// Cayuga-ACL top-level testbench

module cay_acl_tb
  import cay_acl_pkg::*;
  import cay_tb_pkg::*;
#(
    parameter bit          SrcTrieEn   = 1'b1,
    parameter bit          PortRangeEn = 1'b1,
    parameter bit          CountersEn  = 1'b1,
    parameter int unsigned TrieWords   = StageWords,
    parameter int unsigned TrieResults = ResultEntries,
    parameter int unsigned Banks       = BankCount,
    parameter int unsigned BankRules   = BankEntries
);

  // Register fields
  localparam int unsigned EngineEpoch = 0;
  localparam int unsigned EngineBusy = 1;
  localparam int unsigned EngineDrain = 2;
  localparam int unsigned EngineInit = 3;
  localparam int unsigned EngineReadback = 4;

  localparam int unsigned StatusOverflow = 0;
  localparam int unsigned StatusInvalid = 1;
  localparam int unsigned StatusRange = 2;
  localparam int unsigned StatusDiscarded = 3;
  localparam int unsigned StatusEpochFault = 4;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Clock period 2.222 ns at 450 MHz, kept at 10 ns in simulation
  localparam int unsigned InitCycles = CountersEn ? 2100 : 10;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  int unsigned reset_count = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  logic key_valid;
  logic key_ready;
  cay_key_t key;
  logic result_valid;
  logic result_ready;
  cay_result_t result;
  logic awvalid;
  logic awready;
  logic [11:0] awaddr;
  logic [2:0] awprot = '0;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb = 4'hF;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [11:0] araddr;
  logic [2:0] arprot = '0;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  cay_acl #(
      .SrcTrieEn  (SrcTrieEn),
      .PortRangeEn(PortRangeEn),
      .CountersEn (CountersEn),
      .TrieWords  (TrieWords),
      .TrieResults(TrieResults),
      .Banks      (Banks),
      .BankRules  (BankRules)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .key_valid_i    (key_valid),
      .key_ready_o    (key_ready),
      .key_i          (key),
      .result_valid_o (result_valid),
      .result_ready_i (result_ready),
      .result_o       (result),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awprot_i (awprot),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_araddr_i (araddr),
      .s_axi_arprot_i (arprot),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .irq_o          (irq)
  );

  // Error reporting
  int unsigned error_count = 0;
  string test_name;

  function automatic void fail(string text);
    error_count++;
    if (error_count <= 30) $display("[%0d] ERROR: %s", cycle, text);
    else if (error_count == 31) $display("[%0d] ERROR: further errors not printed", cycle);
  endfunction

  function automatic void check(bit cond, string text);
    if (!cond) fail(text);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  `include "cay_acl_tb_axi.svh"
  `include "cay_acl_tb_traffic.svh"
  `include "cay_acl_tb_rules.svh"
  `include "cay_acl_tb_helpers.svh"
  `include "cay_acl_tb_preload.svh"
  `include "cay_acl_tb_tests.svh"
  `include "cay_acl_tb_tests_axi.svh"
  `include "cay_acl_tb_tests_axi_timing.svh"
  `include "cay_acl_tb_tests_axi_review.svh"
  `include "cay_acl_tb_tests_churn.svh"
  `include "cay_acl_tb_classify.svh"
  `include "cay_acl_tb_tests_small.svh"
  `include "cay_acl_tb_tests_spec.svh"
  `include "cay_acl_tb_tests_trie_slot.svh"
  `include "cay_acl_tb_tests_readback.svh"

  // Reset, held for a few cycles and released after a clock edge
  task automatic apply_reset(int unsigned hold = 5);
    #1;
    rst_n = 1'b0;
    reset_count++;
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Wait for init done after reset
  task automatic wait_ready();
    logic [31:0] value;
    logic [1:0] resp;
    int unsigned waited;
    waited = 0;
    while (!key_ready && waited < InitCycles + 200) begin
      @(posedge clk);
      waited++;
    end
    check(key_ready, $sformatf("key_ready_o still low %0d cycles after reset", waited));
    axi_read(RegEngine, value, resp);
    check(value[EngineInit], $sformatf("ENGINE init done clear once ready (0x%08h)", value));
  endtask

  // Select and run the test
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic_classify";
    note($sformatf(
         "test %s, build SrcTrieEn=%0d PortRangeEn=%0d CountersEn=%0d",
         test_name,
         SrcTrieEn,
         PortRangeEn,
         CountersEn
         ));
    tb_init();
    apply_reset();
    if (test_name.substr(0, 8) == "readback_") run_readback_test(test_name);
    else run_named_test(test_name);
    finish_test();
  end

  // Stop a test that hangs
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 3_000_000;
    wait (cycle >= limit);
    fail($sformatf("watchdog: test still running after %0d cycles", limit));
    finish_test();
  end

  task automatic finish_test();
    sb_report();
    if (error_count == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s, %0d error(s)", test_name, error_count);
    $finish;
  endtask

endmodule
