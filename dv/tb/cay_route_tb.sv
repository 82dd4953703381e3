// Route lookup top-level testbench

module cay_route_tb;
  import cay_route_pkg::*;
  import cay_route_tb_pkg::*;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // VRF clear takes one cycle per entry
  localparam int unsigned InitCycles = VrfCount + 100;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned reset_release_cycle = 0;
  int unsigned reset_count = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  logic key_valid;
  logic key_ready;
  cay_route_key_t key;
  logic result_valid;
  logic result_ready;
  cay_route_result_t result;
  logic awvalid;
  logic awready;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [AxiProtWidth-1:0] awprot = '0;
  logic wvalid;
  logic wready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb = '1;
  logic bvalid;
  logic bready;
  logic [AxiRespWidth-1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AxiAddrWidth-1:0] araddr;
  logic [AxiProtWidth-1:0] arprot = '0;
  logic rvalid;
  logic rready;
  logic [AxiDataWidth-1:0] rdata;
  logic [AxiRespWidth-1:0] rresp;
  logic irq;

  cay_route u_dut (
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
    if (error_count <= 40) $display("[%0d] ERROR: %s", cycle, text);
    else if (error_count == 41) $display("[%0d] ERROR: further errors not printed", cycle);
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

  `include "cay_route_tb_axi.svh"
  `include "cay_route_tb_traffic.svh"
  `include "cay_route_tb_host.svh"
  `include "cay_route_tb_selftest.svh"
  `include "cay_route_tb_tests.svh"
  `include "cay_route_tb_tests_directed.svh"
  `include "cay_route_tb_tests_reset.svh"
  `include "cay_route_tb_shapes.svh"
  `include "cay_route_tb_preload.svh"
  `include "cay_route_tb_tests_capacity.svh"
  `include "cay_route_tb_tests_stall.svh"
  `include "cay_route_tb_tests_inplace.svh"

  // Reset, held for a few cycles and released between clock edges
  task automatic apply_reset(int unsigned hold = 5);
    #1;
    rst_n = 1'b0;
    reset_count++;
    repeat (hold) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    fifo_room_reset();
    staged_forget();
  endtask

  // Wait for init done after reset
  task automatic wait_init();
    logic [31:0] value;
    logic [1:0] resp;
    int unsigned waited;
    waited = 0;
    while (!key_ready && waited < InitCycles) begin
      @(posedge clk);
      waited++;
    end
    check(key_ready, $sformatf("key_ready_o still low %0d cycles after reset", waited));
    axi_read(RegEngine, value, resp);
    check(value[EngineInitDoneBit], $sformatf("ENGINE init done clear once ready (0x%08h)", value));
  endtask

  // Select and run the test
  task automatic run_named_test(string name);
    case (name)
      "host_model": test_host_model();
      "basic": test_basic();
      "full_buckets": test_full_buckets();
      "withdraw_merge": test_withdraw_merge();
      "short_route": test_short_route();
      "vrf_replace": test_vrf_replace();
      "churn_small": test_churn_small();
      "throughput": test_throughput();
      "readback": test_readback();
      "first_keys": test_first_keys();
      `define CAY_ROUTE_TB_DISPATCH
      `include "cay_route_tb_tests_directed.svh"
      `include "cay_route_tb_tests_reset.svh"
      `include "cay_route_tb_tests_capacity.svh"
      `include "cay_route_tb_tests_stall.svh"
      `include "cay_route_tb_tests_inplace.svh"
      `undef CAY_ROUTE_TB_DISPATCH
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    note($sformatf("test %s", test_name));
    tb_init();
    if (test_name != "first_keys") begin
      apply_reset();
      if (test_name != "host_model") wait_init();
    end
    run_named_test(test_name);
    finish_test();
  end

  // Stop a test that hangs
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 2_000_000;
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
