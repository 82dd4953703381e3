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
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrCmd = 12'h01C;
  localparam logic [11:0] AddrLastRegister = 12'h024;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] Full = 2'd2;
  localparam int unsigned FifoCountWidth = $clog2(CmdFifoDepth + 1);

  // Model entries: write class, write value, write response, read class, read response
  localparam int unsigned EntryWidth = 2 + StatusWidth;
  localparam int unsigned ClassStatus = 0;
  localparam int unsigned ClassIrqEnable = 1;
  localparam int unsigned ClassCommand = 2;
  localparam int unsigned ClassError = 3;
  localparam int unsigned ReplyError = StatusWidth + 1;
  localparam int unsigned ReplyStatus = StatusWidth;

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

  // Classify an address as the register map does
  function automatic logic word_page(logic [11:0] addr, logic [3:0] page);
    return (addr[11:8] == page) && (addr[1:0] == 2'b00) && (addr[7:2] <= 6'd32);
  endfunction

  function automatic logic [EntryWidth-1:0] write_class(logic [11:0] addr);
    logic [EntryWidth-1:0] result;
    result = '0;
    result[ClassStatus] = (addr == AddrStatus);
    result[ClassIrqEnable] = (addr == AddrIrqEnable);
    result[ClassCommand] = (addr == AddrCmd) || word_page(addr, 4'h1);
    result[ClassError] = !(result[ClassStatus] || result[ClassIrqEnable] || result[ClassCommand]);
    return result;
  endfunction

  function automatic logic [EntryWidth-1:0] read_class(logic [11:0] addr);
    logic [EntryWidth-1:0] result;
    result = '0;
    result[ClassStatus] = (addr == AddrStatus);
    result[ClassError] = !(((addr[1:0] == 2'b00) && (addr <= AddrLastRegister)) ||
                           word_page(addr, 4'h1) || word_page(addr, 4'h2));
    return result;
  endfunction

  // Step a two-entry queue: the oldest entry leaves first, then an arrival joins behind
  function automatic void step_queue(
      input logic [1:0][EntryWidth-1:0] queue, input logic [1:0] count, input logic leave,
      input logic arrive, input logic [EntryWidth-1:0] entry,
      output logic [1:0][EntryWidth-1:0] queue_next, output logic [1:0] count_next);
    queue_next = queue;
    count_next = count;
    if (leave && (count != '0)) begin
      queue_next[0] = queue[1];
      count_next = count - 1'b1;
    end
    if (arrive && (count_next != Full)) begin
      queue_next[count_next[0]] = entry;
      count_next = count_next + 1'b1;
    end
  endfunction

  // Take the handshakes
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;

  assign aw_fire = s_axi_awvalid_i && awready;
  assign w_fire  = s_axi_wvalid_i && wready;
  assign ar_fire = s_axi_arvalid_i && arready;
  assign b_fire  = bvalid && s_axi_bready_i;
  assign r_fire  = rvalid && s_axi_rready_i;

  // Model the specified timing: a request waits until both halves are in and fewer than two
  // responses wait
  logic                                             open_q;
  logic        [               1:0][EntryWidth-1:0] address_queue_q;
  logic        [               1:0][EntryWidth-1:0] address_queue_d;
  logic        [               1:0]                 address_count_q;
  logic        [               1:0]                 address_count_d;
  logic        [               1:0][EntryWidth-1:0] value_queue_q;
  logic        [               1:0][EntryWidth-1:0] value_queue_d;
  logic        [               1:0]                 value_count_q;
  logic        [               1:0]                 value_count_d;
  logic        [               1:0][EntryWidth-1:0] write_reply_q;
  logic        [               1:0][EntryWidth-1:0] write_reply_d;
  logic        [               1:0]                 write_waiting_q;
  logic        [               1:0]                 write_waiting_d;
  logic        [               1:0][EntryWidth-1:0] read_queue_q;
  logic        [               1:0][EntryWidth-1:0] read_queue_d;
  logic        [               1:0]                 read_count_q;
  logic        [               1:0]                 read_count_d;
  logic        [               1:0][EntryWidth-1:0] read_reply_q;
  logic        [               1:0][EntryWidth-1:0] read_reply_d;
  logic        [               1:0]                 read_waiting_q;
  logic        [               1:0]                 read_waiting_d;
  logic        [FifoCountWidth-1:0]                 fifo_count_q;
  logic        [FifoCountWidth-1:0]                 fifo_count_d;

  logic                                             write_go;
  logic                                             read_go;
  logic        [    EntryWidth-1:0]                 address_head;
  logic        [   StatusWidth-1:0]                 value_head;
  logic                                             status_write;
  logic                                             irq_enable_write;
  logic                                             expected_flush;
  logic                                             dropped;
  logic                                             pushed;
  logic        [   StatusWidth-1:0]                 clear_bits;
  cay_status_t                                      hardware_set;
  logic        [   StatusWidth-1:0]                 set_meets_clear;
  logic        [   StatusWidth-1:0]                 set_bits;
  logic        [    EntryWidth-1:0]                 write_reply;
  logic        [    EntryWidth-1:0]                 read_reply;

  assign write_go = (address_count_q != '0) && (value_count_q != '0) && (write_waiting_q != Full);
  assign read_go = (read_count_q != '0) && (read_waiting_q != Full);
  assign address_head = address_queue_q[0];
  assign value_head = value_queue_q[0][StatusWidth-1:0];

  assign status_write = write_go && address_head[ClassStatus];
  assign irq_enable_write = write_go && address_head[ClassIrqEnable];
  assign expected_flush = status_write && ((value_head & status & CommandErrorMask) != '0);
  assign dropped = write_go && address_head[ClassCommand]
                && (fifo_count_q == FifoCountWidth'(CmdFifoDepth));
  assign pushed = write_go && address_head[ClassCommand] && !dropped;
  assign clear_bits = status_write ? value_head : '0;

  always_comb begin
    hardware_set             = '0;
    hardware_set.invalid     = err_invalid_i;
    hardware_set.range       = err_range_i;
    hardware_set.discarded   = err_discarded_i;
    hardware_set.epoch_fault = epoch_fault_i;
  end

  assign set_meets_clear = hardware_set & clear_bits;
  assign set_bits = hardware_set | StatusWidth'(dropped);

  // Answer a write with SLVERR when its address is not writable or the FIFO is full
  always_comb begin
    write_reply = '0;
    write_reply[ReplyError] = address_head[ClassError] || dropped;
    read_reply = '0;
    read_reply[ReplyError] = read_queue_q[0][ClassError];
    read_reply[ReplyStatus] = read_queue_q[0][ClassStatus];
    read_reply[StatusWidth-1:0] = status;
  end

  always_comb begin
    step_queue(address_queue_q, address_count_q, write_go, aw_fire, write_class(s_axi_awaddr_i),
               address_queue_d, address_count_d);
    step_queue(value_queue_q, value_count_q, write_go, w_fire,
               EntryWidth'(s_axi_wdata_i[StatusWidth-1:0]), value_queue_d, value_count_d);
    step_queue(write_reply_q, write_waiting_q, b_fire, write_go, write_reply, write_reply_d,
               write_waiting_d);
    step_queue(read_queue_q, read_count_q, read_go, ar_fire, read_class(s_axi_araddr_i),
               read_queue_d, read_count_d);
    step_queue(read_reply_q, read_waiting_q, r_fire, read_go, read_reply, read_reply_d,
               read_waiting_d);
  end

  // Count FIFO entries as FIFO_FREE reports them
  always_comb begin
    fifo_count_d = fifo_count_q;
    if (expected_flush) begin
      fifo_count_d = '0;
    end else begin
      fifo_count_d = fifo_count_q + FifoCountWidth'(pushed) - FifoCountWidth'(cmd_valid
                                                                             && cmd_ready_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= 1'b0;
      address_queue_q <= '0;
      address_count_q <= '0;
      value_queue_q   <= '0;
      value_count_q   <= '0;
      write_reply_q   <= '0;
      write_waiting_q <= '0;
      read_queue_q    <= '0;
      read_count_q    <= '0;
      read_reply_q    <= '0;
      read_waiting_q  <= '0;
      fifo_count_q    <= '0;
    end else begin
      open_q          <= init_done_i;
      address_queue_q <= address_queue_d;
      address_count_q <= address_count_d;
      value_queue_q   <= value_queue_d;
      value_count_q   <= value_count_d;
      write_reply_q   <= write_reply_d;
      write_waiting_q <= write_waiting_d;
      read_queue_q    <= read_queue_d;
      read_count_q    <= read_count_d;
      read_reply_q    <= read_reply_d;
      read_waiting_q  <= read_waiting_d;
      fifo_count_q    <= fifo_count_d;
    end
  end

  // Remember the last cycle's writes and sets
  logic [StatusWidth-1:0] set_meets_clear_q;
  logic [StatusWidth-1:0] clear_bits_q;
  logic [StatusWidth-1:0] set_bits_q;
  logic                   dropped_q;
  logic                   irq_enable_write_q;
  logic [StatusWidth-1:0] irq_enable_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_meets_clear_q  <= '0;
      clear_bits_q       <= '0;
      set_bits_q         <= '0;
      dropped_q          <= 1'b0;
      irq_enable_write_q <= 1'b0;
      irq_enable_value_q <= '0;
    end else begin
      set_meets_clear_q  <= set_meets_clear;
      clear_bits_q       <= clear_bits;
      set_bits_q         <= set_bits;
      dropped_q          <= dropped;
      irq_enable_write_q <= irq_enable_write;
      irq_enable_value_q <= value_head;
    end
  end

  // Compare the responses at the head of each model queue
  logic                   write_reply_error;
  logic                   read_reply_error;
  logic                   read_reply_status;
  logic [StatusWidth-1:0] read_reply_value;

  assign write_reply_error = write_reply_q[0][ReplyError];
  assign read_reply_error  = read_reply_q[0][ReplyError];
  assign read_reply_status = read_reply_q[0][ReplyStatus];
  assign read_reply_value  = read_reply_q[0][StatusWidth-1:0];

`ifdef FORMAL

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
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
  ClearTakesEffect_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (clear_bits_q & ~set_bits_q & status) == '0);
  OverflowOnDrop_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dropped_q || status.overflow);
  IrqEnableWritten_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !irq_enable_write_q || (irq_enable == irq_enable_value_q));
  FlushOnErrorClear_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush == expected_flush);
  IrqMatchesStatus_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq == ((status & irq_enable) != '0));
  AddressReady_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awready == (open_q && (address_count_q != Full)));
  ValueReady_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wready == (open_q && (value_count_q != Full)));
  ReadReady_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arready == (open_q && (read_count_q != Full)));
  WriteAnswered_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid == (write_waiting_q != '0));
  WriteResponse_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !bvalid || (bresp == (write_reply_error ? RespSlverr : RespOkay)));
  ReadAnswered_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid == (read_waiting_q != '0));
  ReadResponse_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rvalid || (rresp == (read_reply_error ? RespSlverr : RespOkay)));
  ReadStatusValue_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rvalid && read_reply_status) || (rdata[StatusWidth-1:0] == read_reply_value));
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
      set_meets_clear_q != '0 |-> (status & set_meets_clear_q) == set_meets_clear_q);
  ClearTakesEffect_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_bits_q != '0 |-> (status & clear_bits_q & ~set_bits_q) == '0);
  OverflowOnDrop_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dropped |=> status.overflow);
  IrqEnableWritten_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      irq_enable_write |=> irq_enable == irq_enable_value_q);
  FlushOnErrorClear_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expected_flush |-> flush);
  FlushOnlyOnErrorClear_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> expected_flush);
  IrqMatchesStatus_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq == ((status & irq_enable) != '0));
  AddressReady_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awready == (open_q && (address_count_q != Full)));
  ValueReady_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wready == (open_q && (value_count_q != Full)));
  ReadReady_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arready == (open_q && (read_count_q != Full)));
  WriteAnswered_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid == (write_waiting_q != '0));
  WriteResponse_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bvalid |-> bresp == (write_reply_error ? RespSlverr : RespOkay));
  ReadAnswered_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid == (read_waiting_q != '0));
  ReadResponse_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rvalid |-> rresp == (read_reply_error ? RespSlverr : RespOkay));
  ReadStatusValue_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rvalid && read_reply_status |-> rdata == 32'(read_reply_value));
  NoReadyInReset_P :
  assert property (@(posedge clk_i) !rst_ni |-> !(awready || wready || arready));
  NoValidInReset_P :
  assert property (@(posedge clk_i) !rst_ni |-> !(bvalid || rvalid));
  NoReadyBeforeInit_P :
  assert property (@(posedge clk_i) !init_done_i |-> !(awready || wready || arready));

  SetMeetsClear_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) set_meets_clear != '0);
  WriteWaitsForResponse_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (address_count_q != '0) && (value_count_q != '0) && (write_waiting_q == Full));
  ReadWaitsForResponse_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (read_count_q != '0) && (read_waiting_q == Full));

`endif

endmodule
