// Register window proof properties

module cay_window_props
  import cay_acl_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    s_axi_awvalid_i,
    input logic [            11:0] s_axi_awaddr_i,
    input logic [             2:0] s_axi_awprot_i,
    input logic                    s_axi_wvalid_i,
    input logic [            31:0] s_axi_wdata_i,
    input logic [             3:0] s_axi_wstrb_i,
    input logic                    s_axi_bready_i,
    input logic                    s_axi_arvalid_i,
    input logic [            11:0] s_axi_araddr_i,
    input logic [             2:0] s_axi_arprot_i,
    input logic                    s_axi_rready_i,
    input logic                    cmd_ready_i,
    input logic                    epoch_i,
    input logic                    engine_busy_i,
    input logic                    drain_pending_i,
    input logic                    init_done_i,
    input logic                    err_invalid_i,
    input logic                    err_range_i,
    input logic                    err_discarded_i,
    input logic                    epoch_fault_i,
    input logic                    lookup_i,
    input logic [BankIndexWidth:0] lookup_banks_i,
    input logic                    rd_valid_i,
    input logic [    ReadBits-1:0] rd_data_i
);

  localparam logic [11:0] AddrStatus = 12'h010;

  logic                  awready;
  logic                  wready;
  logic                  bvalid;
  logic           [ 1:0] bresp;
  logic                  arready;
  logic                  rvalid;
  logic           [31:0] rdata;
  logic           [ 1:0] rresp;
  logic                  cmd_valid;
  cay_cmd_entry_t        cmd;
  logic                  halt;
  logic                  flush;
  logic                  irq;

  cay_reg_window u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awprot_i (s_axi_awprot_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(arready),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .cmd_valid_o    (cmd_valid),
      .cmd_ready_i    (cmd_ready_i),
      .cmd_o          (cmd),
      .halt_o         (halt),
      .flush_o        (flush),
      .epoch_i        (epoch_i),
      .engine_busy_i  (engine_busy_i),
      .drain_pending_i(drain_pending_i),
      .init_done_i    (init_done_i),
      .err_invalid_i  (err_invalid_i),
      .err_range_i    (err_range_i),
      .err_discarded_i(err_discarded_i),
      .epoch_fault_i  (epoch_fault_i),
      .lookup_i       (lookup_i),
      .lookup_banks_i (lookup_banks_i),
      .rd_valid_i     (rd_valid_i),
      .rd_data_i      (rd_data_i),
      .irq_o          (irq)
  );

  // Read the two registers under test
  cay_status_t                   status;
  logic        [StatusWidth-1:0] irq_enable;

  assign status     = u_window.status_q;
  assign irq_enable = u_window.irq_enable_q;

  // Decode a STATUS write and the hardware sets
  logic                          write_taken;
  logic                          status_write;
  logic        [StatusWidth-1:0] clear_bits;
  cay_status_t                   hardware_set;
  logic        [StatusWidth-1:0] set_meets_clear;

  assign write_taken  = s_axi_awvalid_i && s_axi_wvalid_i && awready;
  assign status_write = write_taken && (s_axi_awaddr_i == AddrStatus);
  assign clear_bits   = status_write ? s_axi_wdata_i[StatusWidth-1:0] : '0;

  always_comb begin
    hardware_set             = '0;
    hardware_set.invalid     = err_invalid_i;
    hardware_set.range       = err_range_i;
    hardware_set.discarded   = err_discarded_i;
    hardware_set.epoch_fault = epoch_fault_i;
  end

  assign set_meets_clear = hardware_set & clear_bits;

`ifdef FORMAL

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Remember the last cycle
  logic [StatusWidth-1:0] set_meets_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_meets_clear_q <= '0;
    end else begin
      set_meets_clear_q <= set_meets_clear;
    end
  end

  // Init done comes from a flop of the same reset and stays high until reset
  logic init_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
    end else if (init_done_i) begin
      init_seen_q <= 1'b1;
    end
  end

  InitLowInReset_M :
  assume property (@(posedge clk_i) rst_ni || !init_done_i);
  InitStaysHigh_M :
  assume property (@(posedge clk_i) !init_seen_q || init_done_i);

  SetWinsOverClear_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (set_meets_clear_q & ~status) == '0);
  FlushOnErrorClear_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush == (status_write
      && ((s_axi_wdata_i[StatusWidth-1:0]
      & CommandErrorMask) != '0)));
  IrqMatchesStatus_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq == ((status & irq_enable) != '0));
  NoReadyInReset_P :
  assert property (@(posedge clk_i) rst_ni || !(awready || wready || arready));
  NoValidInReset_P :
  assert property (@(posedge clk_i) rst_ni || !(bvalid || rvalid));
  NoReadyBeforeInit_P :
  assert property (@(posedge clk_i) init_done_i || !(awready || wready || arready));

`else

  // Check the stimulus
  InitLowInReset_M :
  assume property (@(posedge clk_i) !rst_ni |-> !init_done_i);
  InitStaysHigh_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) $past(init_done_i) |-> init_done_i);

  SetWinsOverClear_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_meets_clear != '0 |=> (status & $past(set_meets_clear)) == $past(set_meets_clear));
  FlushOnErrorClear_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_write
      && ((s_axi_wdata_i[StatusWidth-1:0] & CommandErrorMask) != '0)
      |-> flush);
  FlushOnlyOnErrorClear_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> status_write);
  IrqMatchesStatus_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq == ((status & irq_enable) != '0));
  NoReadyInReset_P :
  assert property (@(posedge clk_i) !rst_ni |-> !(awready || wready || arready));
  NoValidInReset_P :
  assert property (@(posedge clk_i) !rst_ni |-> !(bvalid || rvalid));
  NoReadyBeforeInit_P :
  assert property (@(posedge clk_i) !init_done_i |-> !(awready || wready || arready));

  SetMeetsClear_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) set_meets_clear != '0);

`endif

endmodule
