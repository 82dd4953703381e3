// Gate-level reset from unknown state

`timescale 1ns / 1ps

module cay_gate_reset_tb;
  import cay_acl_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // Outputs
  logic key_ready;
  logic result_valid;
  cay_result_t result;
  logic awready;
  logic wready;
  logic bvalid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // Idle inputs, every sink ready
  cay_acl_netlist u_netlist (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .key_valid_i    (1'b0),
      .key_ready_o    (key_ready),
      .key_i          ('0),
      .result_valid_o (result_valid),
      .result_ready_i (1'b1),
      .result_o       (result),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (12'h000),
      .s_axi_awprot_i (3'b000),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (32'h0),
      .s_axi_wstrb_i  (4'h0),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(arready),
      .s_axi_araddr_i (12'h000),
      .s_axi_arprot_i (3'b000),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (1'b1),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .irq_o          (irq)
  );

  wire [7:0] control = {key_ready, result_valid, awready, wready, bvalid, arready, rvalid, irq};

  // Report unknown control outputs
  task automatic check_known(input string when, input int unsigned cycle);
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 20) begin
        $display(
            "ERROR: %s cycle %0d: key_ready %b result_valid %b awready %b wready %b bvalid %b arready %b rvalid %b irq %b",
            when, cycle, key_ready, result_valid, awready, wready, bvalid, arready, rvalid, irq);
      end
    end
  endtask

  initial begin
    int unsigned ready_cycle;
    ready_cycle = 0;

    // Hold reset from time zero
    $display("reset held for %0d cycles from unknown state", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    #1 check_known("in reset", ResetCycles);
    if (!$isunknown(control) && (result_valid || bvalid || rvalid)) begin
      errors++;
      $display("ERROR: a response is valid in reset");
    end

    // Release after a clock edge and watch the control outputs
    rst_n <= 1'b1;
    $display("reset released, checking %0d cycles", CheckCycles);
    for (int unsigned cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(posedge clk);
      #1 check_known("after reset", cycle);
      if (key_ready === 1'b1 && ready_cycle == 0) ready_cycle = cycle;
      if (cycle % 100 == 0) $display("cycle %0d, control outputs %b", cycle, control);
    end
    if (ready_cycle == 0) begin
      errors++;
      $display("ERROR: key_ready_o never rose after reset");
    end else begin
      $display("key_ready_o rose %0d cycles after reset", ready_cycle);
    end

    if (errors == 0) $display("TEST PASSED: gate_reset");
    else $display("TEST FAILED: gate_reset, %0d error(s)", errors);
    $finish;
  end

endmodule
