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

  localparam logic [11:0] AddrEngine = 12'h00C;
  localparam logic [11:0] AddrStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrCmd = 12'h01C;
  localparam logic [11:0] AddrLastRegister = 12'h024;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] Full = 2'd2;
  localparam int unsigned FifoCountWidth = $clog2(CmdFifoDepth + 1);
  localparam int unsigned ReadCountWidth = $clog2(CmdFifoDepth + 1);
  localparam int unsigned EngineWidth = 5;

  // Model entries: write class, write value, write response, read class, read response
  localparam int unsigned QueueWidth = 3 + StatusWidth;
  localparam int unsigned ClassStatus = 0;
  localparam int unsigned ClassIrqEnable = 1;
  localparam int unsigned ClassCommand = 2;
  localparam int unsigned ClassError = 3;
  localparam int unsigned ClassCmdRegister = 4;
  localparam int unsigned ClassEngine = 5;
  localparam int unsigned ReplyEngine = StatusWidth + 2;
  localparam int unsigned ReplyError = StatusWidth + 1;
  localparam int unsigned ReplyStatus = StatusWidth;

  // Name the model queues
  localparam int unsigned QueueAddress = 0;
  localparam int unsigned QueueValue = 1;
  localparam int unsigned QueueWriteReply = 2;
  localparam int unsigned QueueRead = 3;
  localparam int unsigned QueueReadReply = 4;
  localparam int unsigned Queues = 5;

`ifdef FORMAL
  // Compare only bits 4:0 of the read data in the proof. The whole word pulls the read-back
  // register and both 32-bit counters into the cone and makes the proof much longer. The buffer
  // proof holds the whole word.
  localparam int unsigned CheckedReadBits = StatusWidth;
`else
  localparam int unsigned CheckedReadBits = 32;
`endif

  `include "cay_queue_step.svh"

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

  function automatic logic [QueueWidth-1:0] write_class(logic [11:0] addr);
    logic [QueueWidth-1:0] result;
    result = '0;
    result[ClassStatus] = (addr == AddrStatus);
    result[ClassIrqEnable] = (addr == AddrIrqEnable);
    result[ClassCommand] = (addr == AddrCmd) || word_page(addr, 4'h1);
    result[ClassError] = !(result[ClassStatus] || result[ClassIrqEnable] || result[ClassCommand]);
    result[ClassCmdRegister] = (addr == AddrCmd);
    return result;
  endfunction

  function automatic logic [QueueWidth-1:0] read_class(logic [11:0] addr);
    logic [QueueWidth-1:0] result;
    result = '0;
    result[ClassStatus] = (addr == AddrStatus);
    result[ClassEngine] = (addr == AddrEngine);
    result[ClassError] = !(((addr[1:0] == 2'b00) && (addr <= AddrLastRegister)) ||
                           word_page(addr, 4'h1) || word_page(addr, 4'h2));
    return result;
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
  logic [Queues-1:0][1:0][QueueWidth-1:0] queue_q;
  logic [Queues-1:0][1:0][QueueWidth-1:0] queue_d;
  logic [Queues-1:0][1:0] count_q;
  logic [Queues-1:0][1:0] count_d;
  logic [Queues-1:0] leave;
  logic [Queues-1:0] arrive;
  logic [Queues-1:0][QueueWidth-1:0] arrival;

  logic open_q;
  logic [FifoCountWidth-1:0] fifo_count_q;
  logic [FifoCountWidth-1:0] fifo_count_d;
  logic write_waiting;
  logic read_waiting;
  logic write_go;
  logic read_go;
  logic write_held;
  logic read_held;
  logic [QueueWidth-1:0] address_head;
  logic [StatusWidth-1:0] value_head;
  logic status_write;
  logic irq_enable_write;
  logic expected_flush;
  logic dropped;
  logic pushed;
  logic [StatusWidth-1:0] clear_bits;
  cay_status_t hardware_set;
  logic [StatusWidth-1:0] set_meets_clear;
  logic [StatusWidth-1:0] set_bits;
  logic [QueueWidth-1:0] write_reply;
  logic [QueueWidth-1:0] read_reply;

  assign write_waiting = (count_q[QueueAddress] != '0) && (count_q[QueueValue] != '0);
  assign read_waiting = (count_q[QueueRead] != '0);
  assign write_go = write_waiting && (count_q[QueueWriteReply] != Full);
  assign read_go = read_waiting && (count_q[QueueReadReply] != Full);
  assign write_held = write_waiting && (count_q[QueueWriteReply] == Full);
  assign read_held = read_waiting && (count_q[QueueReadReply] == Full);
  assign address_head = queue_q[QueueAddress][0];
  assign value_head = queue_q[QueueValue][0][StatusWidth-1:0];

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

  // Follow the READs pushed and not yet resolved: those in the FIFO, the one the engine took in
  // the last cycle and those started and not yet captured. The engine reports an error in the
  // cycle after it takes an entry that starts nothing.
  logic                      read_write;
  logic                      read_push;
  logic                      pop;
  logic                      read_pop;
  logic                      error_pulse;
  logic                      read_start;
  logic                      reads_open;
  logic                      last_read_lost;
  logic                      last_read_captured;
  logic [   EngineWidth-1:0] engine_value;
  logic [ReadCountWidth-1:0] reads_in_fifo_q;
  logic [ReadCountWidth-1:0] reads_started_q;
  logic                      read_taken_q;
  logic                      last_lost_q;
  logic                      capture_q;
  logic                      readback_valid_q;
  logic                      halted_read_q;

  assign read_write = write_go && address_head[ClassCmdRegister]
                   && (value_head[OpcodeWidth-1:0] == OpRead);
  assign read_push = read_write && !dropped;
  assign pop = cmd_valid && cmd_ready_i;
  assign read_pop = pop && (cmd.kind == EntryCommand) && (cmd.payload[OpcodeWidth-1:0] == OpRead);
  assign error_pulse = err_invalid_i || err_range_i || err_discarded_i;
  assign read_start = read_taken_q && !error_pulse;
  assign reads_open = (reads_in_fifo_q != '0) || read_taken_q || (reads_started_q != '0);

  // Lose the last READ pushed when a flush empties a FIFO that holds a READ, or when the engine
  // rejects the READ it took and no READ waits behind it
  assign last_read_lost = (expected_flush && (reads_in_fifo_q != '0))
                       || (read_taken_q && error_pulse && (reads_in_fifo_q == '0));

  // Take a capture as the last READ's when no READ pushed is open and the last was not lost
  assign last_read_captured = capture_q && !reads_open && !last_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_in_fifo_q  <= '0;
      reads_started_q  <= '0;
      read_taken_q     <= 1'b0;
      last_lost_q      <= 1'b0;
      capture_q        <= 1'b0;
      readback_valid_q <= 1'b0;
      halted_read_q    <= 1'b0;
    end else begin
      if (expected_flush) begin
        reads_in_fifo_q <= '0;
      end else begin
        reads_in_fifo_q <= reads_in_fifo_q + ReadCountWidth'(read_push) - ReadCountWidth'(read_pop);
      end
      reads_started_q <= reads_started_q + ReadCountWidth'(read_start)
                       - ReadCountWidth'(rd_valid_i);
      read_taken_q <= read_pop;
      capture_q <= rd_valid_i;
      if (read_push) begin
        last_lost_q <= 1'b0;
      end else if (last_read_lost) begin
        last_lost_q <= 1'b1;
      end
      if (read_write) begin
        readback_valid_q <= 1'b0;
      end else if (last_read_captured) begin
        readback_valid_q <= 1'b1;
      end
      halted_read_q <= read_pop && (halt || error_pulse);
    end
  end

  // Build the ENGINE word from the model
  assign engine_value = {
    readback_valid_q, open_q, drain_pending_i, (fifo_count_q != '0) || engine_busy_i, epoch_i
  };

  // Answer a write with SLVERR when its address is not writable or the FIFO is full
  always_comb begin
    write_reply = '0;
    write_reply[ReplyError] = address_head[ClassError] || dropped;
    read_reply = '0;
    read_reply[ReplyError] = queue_q[QueueRead][0][ClassError];
    read_reply[ReplyStatus] = queue_q[QueueRead][0][ClassStatus];
    read_reply[ReplyEngine] = queue_q[QueueRead][0][ClassEngine];
    read_reply[StatusWidth-1:0] = queue_q[QueueRead][0][ClassEngine] ? StatusWidth'(engine_value)
                                                                      : status;
  end

  // Join each queue to its handshakes
  always_comb begin
    leave[QueueAddress]      = write_go;
    arrive[QueueAddress]     = aw_fire;
    arrival[QueueAddress]    = write_class(s_axi_awaddr_i);
    leave[QueueValue]        = write_go;
    arrive[QueueValue]       = w_fire;
    arrival[QueueValue]      = QueueWidth'(s_axi_wdata_i[StatusWidth-1:0]);
    leave[QueueWriteReply]   = b_fire;
    arrive[QueueWriteReply]  = write_go;
    arrival[QueueWriteReply] = write_reply;
    leave[QueueRead]         = read_go;
    arrive[QueueRead]        = ar_fire;
    arrival[QueueRead]       = read_class(s_axi_araddr_i);
    leave[QueueReadReply]    = r_fire;
    arrive[QueueReadReply]   = read_go;
    arrival[QueueReadReply]  = read_reply;
  end

  // Step every queue
  always_comb begin
    for (int i = 0; i < Queues; i++) begin
      step_queue(queue_q[i], count_q[i], leave[i], arrive[i], arrival[i], queue_d[i], count_d[i]);
    end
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
      open_q       <= 1'b0;
      queue_q      <= '0;
      count_q      <= '0;
      fifo_count_q <= '0;
    end else begin
      open_q       <= init_done_i;
      queue_q      <= queue_d;
      count_q      <= count_d;
      fifo_count_q <= fifo_count_d;
    end
  end

  // Remember the last cycle's writes, sets and held responses
  logic [    StatusWidth-1:0] set_meets_clear_q;
  logic [    StatusWidth-1:0] clear_bits_q;
  logic [    StatusWidth-1:0] set_bits_q;
  logic                       dropped_q;
  logic                       irq_enable_write_q;
  logic [    StatusWidth-1:0] irq_enable_value_q;
  logic                       write_stalled_q;
  logic [                1:0] bresp_q;
  logic                       read_stalled_q;
  logic [CheckedReadBits+1:0] read_output;
  logic [CheckedReadBits+1:0] read_output_q;

  assign read_output = {rresp, rdata[CheckedReadBits-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_meets_clear_q  <= '0;
      clear_bits_q       <= '0;
      set_bits_q         <= '0;
      dropped_q          <= 1'b0;
      irq_enable_write_q <= 1'b0;
      irq_enable_value_q <= '0;
      write_stalled_q    <= 1'b0;
      bresp_q            <= '0;
      read_stalled_q     <= 1'b0;
      read_output_q      <= '0;
    end else begin
      set_meets_clear_q  <= set_meets_clear;
      clear_bits_q       <= clear_bits;
      set_bits_q         <= set_bits;
      dropped_q          <= dropped;
      irq_enable_write_q <= irq_enable_write;
      irq_enable_value_q <= value_head;
      write_stalled_q    <= bvalid && !s_axi_bready_i;
      bresp_q            <= bresp;
      read_stalled_q     <= rvalid && !s_axi_rready_i;
      read_output_q      <= read_output;
    end
  end

  // Compare the responses at the head of each model queue
  logic                   write_reply_error;
  logic                   read_reply_error;
  logic                   read_reply_status;
  logic                   read_reply_engine;
  logic [StatusWidth-1:0] read_reply_value;
  logic                   read_value_match;

  assign write_reply_error = queue_q[QueueWriteReply][0][ReplyError];
  assign read_reply_error  = queue_q[QueueReadReply][0][ReplyError];
  assign read_reply_status = queue_q[QueueReadReply][0][ReplyStatus];
  assign read_reply_engine = queue_q[QueueReadReply][0][ReplyEngine];
  assign read_reply_value  = queue_q[QueueReadReply][0][StatusWidth-1:0];
  assign read_value_match  = rdata[CheckedReadBits-1:0] == CheckedReadBits'(read_reply_value);

  // Note when init done has been high since reset
  logic init_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
    end else if (init_done_i) begin
      init_seen_q <= 1'b1;
    end
  end

  `include "cay_formal_reset.svh"

  // Init done comes from a flop of the same reset and stays high until reset. Simulation
  // checks these on the stimulus.
  InitLowInReset_M :
  assume property (@(posedge clk_i) rst_ni || !init_done_i);
  InitStaysHigh_M :
  assume property (@(posedge clk_i) !init_seen_q || init_done_i);

  // A READ that the engine takes under halt, or in the cycle of an error, starts nothing, so an
  // error follows in the next cycle. The engine counts its own errors of the last cycle as a
  // halt, because STATUS shows them only a cycle later.
  HaltedReadRejected_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !halted_read_q || error_pulse);

  // Read-back data returns only for a READ started and not yet captured
  ReturnNeedsRead_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !rd_valid_i || (reads_started_q != '0));

  // Write each property once, as one expression that Yosys can read without SVA implications
  `define CAY_WINDOW_PROPERTY(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  // Check the status register
  `CAY_WINDOW_PROPERTY(SetWinsOverClear_P, (set_meets_clear_q & ~status) == '0)
  `CAY_WINDOW_PROPERTY(ClearTakesEffect_P, (clear_bits_q & ~set_bits_q & status) == '0)
  `CAY_WINDOW_PROPERTY(OverflowOnDrop_P, !dropped_q || status.overflow)
  `CAY_WINDOW_PROPERTY(IrqEnableWritten_P,
                       !irq_enable_write_q || (irq_enable == irq_enable_value_q))
  `CAY_WINDOW_PROPERTY(FlushOnErrorClear_P, flush == expected_flush)
  `CAY_WINDOW_PROPERTY(IrqMatchesStatus_P, irq == ((status & irq_enable) != '0))

  // Check the FIFO count that FIFO_FREE reports. The proof needs it as well, because the drop
  // properties take minutes to converge without it and seconds with it.
  `CAY_WINDOW_PROPERTY(FifoCountMatches_P, fifo_count_q == u_window.fifo_count)

  // Check the requests taken
  `CAY_WINDOW_PROPERTY(AddressReady_P, awready == (open_q && (count_q[QueueAddress] != Full)))
  `CAY_WINDOW_PROPERTY(ValueReady_P, wready == (open_q && (count_q[QueueValue] != Full)))
  `CAY_WINDOW_PROPERTY(ReadReady_P, arready == (open_q && (count_q[QueueRead] != Full)))

  // Check that no request or response meets a full model queue, so the model drops nothing
  for (genvar i = 0; i < Queues; i++) begin : gen_queue
    `CAY_WINDOW_PROPERTY(QueueRoom_P, !(arrive[i] && !leave[i] && (count_q[i] == Full)))
  end

  // Check the responses
  `CAY_WINDOW_PROPERTY(WriteAnswered_P, bvalid == (count_q[QueueWriteReply] != '0))
  `CAY_WINDOW_PROPERTY(WriteResponse_P,
                       !bvalid || (bresp == (write_reply_error ? RespSlverr : RespOkay)))
  `CAY_WINDOW_PROPERTY(WriteResponseHeld_P, !write_stalled_q || (bvalid && (bresp == bresp_q)))
  `CAY_WINDOW_PROPERTY(ReadAnswered_P, rvalid == (count_q[QueueReadReply] != '0))
  `CAY_WINDOW_PROPERTY(ReadResponse_P,
                       !rvalid || (rresp == (read_reply_error ? RespSlverr : RespOkay)))
  `CAY_WINDOW_PROPERTY(ReadStatusValue_P, !(rvalid && read_reply_status) || read_value_match)
  `CAY_WINDOW_PROPERTY(ReadEngineValue_P, !(rvalid && read_reply_engine) || read_value_match)

  // Check read-back valid against the rule
  `CAY_WINDOW_PROPERTY(ReadbackValidRule_P, u_window.readback_valid_q == readback_valid_q)

  // Check that the window counts the open READs as the model does. These keep pdr fast.
  `CAY_WINDOW_PROPERTY(ReadsQueuedMatch_P, u_window.reads_queued_q == reads_in_fifo_q)
  `CAY_WINDOW_PROPERTY(ReadPoppedMatch_P, u_window.read_popped_q == read_taken_q)
  `CAY_WINDOW_PROPERTY(ReadsIssuedMatch_P, u_window.reads_issued_q == reads_started_q)

  // The window marks the last READ lost as soon as any READ is rejected. It may run ahead of the
  // model only under halt with a READ still in the FIFO or just taken, which is lost as well.
  `CAY_WINDOW_PROPERTY(
      LostEarlyUnderHalt_P,
      !(u_window.read_lost_q && !last_lost_q) || (halt && ((reads_in_fifo_q != '0) || read_taken_q)))
  `CAY_WINDOW_PROPERTY(ReadResponseHeld_P,
                       !read_stalled_q || (rvalid && (read_output == read_output_q)))

  `undef CAY_WINDOW_PROPERTY

  // Check the outputs in reset and before init done
  NoReadyInReset_P :
  assert property (@(posedge clk_i) rst_ni || !(awready || wready || arready));
  NoValidInReset_P :
  assert property (@(posedge clk_i) rst_ni || !(bvalid || rvalid));
  NoReadyBeforeInit_P :
  assert property (@(posedge clk_i) init_done_i || !(awready || wready || arready));

`ifndef FORMAL
  SetMeetsClear_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) set_meets_clear != '0);
  WriteWaitsForResponse_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_held);
  ReadWaitsForResponse_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_held);
  CaptureNotLast_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) capture_q && reads_open);
  LastReadLost_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) last_read_lost && reads_open);
`endif

endmodule
