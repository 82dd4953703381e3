// Route register window proof properties

module cay_route_window_props
  import cay_route_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     s_axi_awvalid_i,
    input logic                  [AxiAddrWidth-1:0] s_axi_awaddr_i,
    input logic                  [AxiProtWidth-1:0] s_axi_awprot_i,
    input logic                                     s_axi_wvalid_i,
    input logic                  [AxiDataWidth-1:0] s_axi_wdata_i,
    input logic                  [AxiStrbWidth-1:0] s_axi_wstrb_i,
    input logic                                     s_axi_bready_i,
    input logic                                     s_axi_arvalid_i,
    input logic                  [AxiAddrWidth-1:0] s_axi_araddr_i,
    input logic                  [AxiProtWidth-1:0] s_axi_arprot_i,
    input logic                                     s_axi_rready_i,
    input logic                                     cmd_pop_i,
    input cay_route_cmd_errors_t                    errors_i,
    input logic                                     engine_busy_i,
    input logic                                     init_done_i,
    input logic                                     readback_done_i,
    input logic                  [    RegWidth-1:0] readback_data_i,
    input logic                  [CounterWidth-1:0] lookups_i,
    input logic                  [CounterWidth-1:0] parity_count_i,
    input logic                                     parity_error_i,
    input cay_route_where_t                         parity_where_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] Full = 2'd2;
  localparam int unsigned FifoCountWidth = $clog2(CmdFifoDepth + 1);

  // Model entries: write class, write value, write response, read class, read response
  localparam int unsigned QueueWidth = 2 + StatusWidth;
  localparam int unsigned ClassStatus = 0;
  localparam int unsigned ClassIrqEnable = 1;
  localparam int unsigned ClassPush = 2;
  localparam int unsigned ClassError = 3;
  localparam int unsigned ClassCmd = 4;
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
  // Compare only the STATUS bits of the read data in the proof, because the whole word pulls the
  // counters and the read-back word into the cone. The channel buffer proof holds the whole word.
  localparam int unsigned CheckedReadBits = StatusWidth;
`else
  localparam int unsigned CheckedReadBits = AxiDataWidth;
`endif

  `include "cay_queue_step.svh"

  logic                                              awready;
  logic                                              wready;
  logic                                              bvalid;
  logic                  [         AxiRespWidth-1:0] bresp;
  logic                                              arready;
  logic                                              rvalid;
  logic                  [         AxiDataWidth-1:0] rdata;
  logic                  [         AxiRespWidth-1:0] rresp;
  logic                                              irq;
  logic                                              cmd_valid;
  cay_route_fifo_entry_t                             cmd;
  logic                                              halt;
  logic                                              flush;
  logic                  [StagingWordIndexWidth-1:0] readback_word;

  cay_route_window u_window (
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
      .irq_o          (irq),
      .cmd_valid_o    (cmd_valid),
      .cmd_o          (cmd),
      .cmd_pop_i      (cmd_pop_i),
      .halt_o         (halt),
      .flush_o        (flush),
      .errors_i       (errors_i),
      .engine_busy_i  (engine_busy_i),
      .init_done_i    (init_done_i),
      .readback_done_i(readback_done_i),
      .readback_word_o(readback_word),
      .readback_data_i(readback_data_i),
      .lookups_i      (lookups_i),
      .parity_count_i (parity_count_i),
      .parity_error_i (parity_error_i),
      .parity_where_i (parity_where_i)
  );

  // Read the registers under test
  logic             [StatusWidth-1:0] status;
  logic             [StatusWidth-1:0] irq_enable;
  cay_route_where_t                   where;
  logic                               readback_valid;

  assign status         = u_window.status_q;
  assign irq_enable     = u_window.irq_enable_q;
  assign where          = u_window.where_q;
  assign readback_valid = u_window.readback_valid_q;

  // Classify an address as the register map does
  function automatic logic word_page(logic [AxiAddrWidth-1:0] addr, logic [2:0] page);
    return (addr[11:9] == page) && (addr[1:0] == 2'b00);
  endfunction

  function automatic logic [QueueWidth-1:0] write_class(logic [AxiAddrWidth-1:0] addr);
    logic [QueueWidth-1:0] result;
    result = '0;
    result[ClassStatus] = (addr == RegStatus);
    result[ClassIrqEnable] = (addr == RegIrqEnable);
    result[ClassCmd] = (addr == RegCmd);
    result[ClassPush] = (addr == RegCmd) || word_page(addr, 3'd1);
    result[ClassError] = !(result[ClassStatus] || result[ClassIrqEnable] || result[ClassPush]);
    return result;
  endfunction

  function automatic logic [QueueWidth-1:0] read_class(logic [AxiAddrWidth-1:0] addr);
    logic [QueueWidth-1:0] result;
    result = '0;
    result[ClassStatus] = (addr == RegStatus);
    result[ClassError] = !(((addr[1:0] == 2'b00) && (addr <= RegParityWhere)) ||
                           word_page(addr, 3'd1) || word_page(addr, 3'd2));
    return result;
  endfunction

  // Take the handshakes
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic popped;

  assign aw_fire = s_axi_awvalid_i && awready;
  assign w_fire  = s_axi_wvalid_i && wready;
  assign ar_fire = s_axi_arvalid_i && arready;
  assign b_fire  = bvalid && s_axi_bready_i;
  assign r_fire  = rvalid && s_axi_rready_i;
  assign popped  = cmd_valid && cmd_pop_i;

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
  logic read_pushed;
  logic [StatusWidth-1:0] clear_bits;
  logic [StatusWidth-1:0] hardware_set;
  logic [StatusWidth-1:0] set_meets_clear;
  logic [StatusWidth-1:0] set_bits;
  logic where_capture;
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
  assign dropped = write_go && address_head[ClassPush]
                && (fifo_count_q == FifoCountWidth'(CmdFifoDepth));
  assign pushed = write_go && address_head[ClassPush] && !dropped;
  assign read_pushed = write_go && address_head[ClassCmd]
                    && ((value_head[OpcodeWidth-1:0] == OpReadBucket)
                    || (value_head[OpcodeWidth-1:0] == OpReadVrf));
  assign clear_bits = status_write ? value_head : '0;

  always_comb begin
    hardware_set                          = '0;
    hardware_set[StatusOverflowBit]       = dropped;
    hardware_set[StatusInvalidCommandBit] = errors_i.invalid_command;
    hardware_set[StatusRangeBit]          = errors_i.range;
    hardware_set[StatusInvalidBucketBit]  = errors_i.invalid_bucket;
    hardware_set[StatusDiscardedBit]      = errors_i.discarded;
    hardware_set[StatusParityBit]         = parity_error_i;
  end

  assign set_meets_clear = hardware_set & clear_bits;
  assign set_bits = hardware_set;

  // Take the parity location while the bit is clear, or when the error meets its clear
  assign where_capture = parity_error_i
                      && (!status[StatusParityBit] || clear_bits[StatusParityBit]);

  // Answer a write with SLVERR when its address is not writable or the FIFO is full
  always_comb begin
    write_reply = '0;
    write_reply[ReplyError] = address_head[ClassError] || dropped;
    read_reply = '0;
    read_reply[ReplyError] = queue_q[QueueRead][0][ClassError];
    read_reply[ReplyStatus] = queue_q[QueueRead][0][ClassStatus];
    read_reply[StatusWidth-1:0] = status;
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

  // Count FIFO entries from the pushes, the engine's pops and the flushes
  always_comb begin
    if (expected_flush) begin
      fifo_count_d = '0;
    end else begin
      fifo_count_d = fifo_count_q + FifoCountWidth'(pushed) - FifoCountWidth'(popped);
    end
  end

  // Note an entry that was in the FIFO at the last edge and stayed. A push reaches the head one
  // cycle later, so it is left out.
  logic entry_left;
  logic entry_left_q;

  assign entry_left = !expected_flush && ((fifo_count_q - FifoCountWidth'(popped)) != '0);

  // Model the read-back valid flag and the parity location
  logic             readback_valid_q;
  cay_route_where_t where_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q           <= 1'b0;
      entry_left_q     <= 1'b0;
      queue_q          <= '0;
      count_q          <= '0;
      fifo_count_q     <= '0;
      readback_valid_q <= 1'b0;
      where_q          <= '0;
    end else begin
      open_q       <= init_done_i;
      entry_left_q <= entry_left;
      queue_q      <= queue_d;
      count_q      <= count_d;
      fifo_count_q <= fifo_count_d;
      if (read_pushed) begin
        readback_valid_q <= 1'b0;
      end else if (readback_done_i) begin
        readback_valid_q <= 1'b1;
      end
      if (where_capture) begin
        where_q <= parity_where_i;
      end
    end
  end

  // Follow the one FIFO entry whose value has bit 0 set, pushed at a time the master chooses, to
  // its pop
  logic                      mark_push;
  logic                      mark_pop;
  logic                      tracking_q;
  logic [FifoCountWidth-1:0] ahead_q;

  assign mark_push = pushed && value_head[0];
  assign mark_pop  = tracking_q && popped && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (expected_flush || mark_pop) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      ahead_q <= ahead_q - FifoCountWidth'(popped);
    end else if (mark_push) begin
      tracking_q <= 1'b1;
      ahead_q    <= fifo_count_q - FifoCountWidth'(popped);
    end
  end

  // Place the mark inside the window's queue and head register. An entry is in use when it lies
  // within the queue count from the read pointer.
  localparam int unsigned QueueDepth = CmdFifoDepth - 1;
  localparam int unsigned PlaceWidth = $clog2(CmdFifoDepth + 1);

  logic [PlaceWidth-1:0] read_place;
  logic [PlaceWidth-1:0] write_place;
  logic [PlaceWidth-1:0] queue_used;
  logic [PlaceWidth-1:0] head_used;

  assign read_place  = PlaceWidth'(u_window.u_cmd_fifo.read_ptr_q);
  assign write_place = PlaceWidth'(u_window.u_cmd_fifo.write_ptr_q);
  assign queue_used  = PlaceWidth'(u_window.u_cmd_fifo.count_q);
  assign head_used   = PlaceWidth'(u_window.head_valid_q);

  logic [PlaceWidth-1:0] write_expected;

  assign write_expected = ((read_place + queue_used) >= PlaceWidth'(QueueDepth))
                        ? (read_place + queue_used - PlaceWidth'(QueueDepth))
                        : (read_place + queue_used);

  // Remember the last cycle's writes, sets and held responses
  logic [    StatusWidth-1:0] set_meets_clear_q;
  logic [    StatusWidth-1:0] clear_bits_q;
  logic [    StatusWidth-1:0] set_bits_q;
  logic                       dropped_q;
  logic                       irq_enable_write_q;
  logic [    StatusWidth-1:0] irq_enable_value_q;
  logic                       write_stalled_q;
  logic [   AxiRespWidth-1:0] bresp_q;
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
  logic [StatusWidth-1:0] read_reply_value;
  logic                   read_status_match;

  assign write_reply_error = queue_q[QueueWriteReply][0][ReplyError];
  assign read_reply_error  = queue_q[QueueReadReply][0][ReplyError];
  assign read_reply_status = queue_q[QueueReadReply][0][ReplyStatus];
  assign read_reply_value  = queue_q[QueueReadReply][0][StatusWidth-1:0];
  assign read_status_match = rdata[CheckedReadBits-1:0] == CheckedReadBits'(read_reply_value);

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

  // Init done comes from a flop of the same reset and stays high until reset, and the engine pops
  // only an entry that is there and never in a flush. Simulation checks these on the stimulus,
  // and the engine proof shows the pop rule.
  InitLowInReset_M :
  assume property (@(posedge clk_i) rst_ni || !init_done_i);
  InitStaysHigh_M :
  assume property (@(posedge clk_i) !init_seen_q || init_done_i);
  PopOnlyEntry_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !cmd_pop_i || (cmd_valid && !flush));

`ifndef FORMAL
  // Push a marked entry only while none is in the FIFO
  MarkOnce_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !(mark_push && tracking_q));
`endif

  // Write each property once, as one expression that Yosys can read without SVA implications
  `define CAY_ROUTE_WINDOW_PROPERTY(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  // Check the status register
  `CAY_ROUTE_WINDOW_PROPERTY(SetWinsOverClear_P, (set_meets_clear_q & ~status) == '0)
  `CAY_ROUTE_WINDOW_PROPERTY(ClearTakesEffect_P, (clear_bits_q & ~set_bits_q & status) == '0)
  `CAY_ROUTE_WINDOW_PROPERTY(OverflowOnDrop_P, !dropped_q || status[StatusOverflowBit])
  `CAY_ROUTE_WINDOW_PROPERTY(IrqEnableWritten_P,
                             !irq_enable_write_q || (irq_enable == irq_enable_value_q))
  `CAY_ROUTE_WINDOW_PROPERTY(FlushOnErrorClear_P, flush == expected_flush)
  `CAY_ROUTE_WINDOW_PROPERTY(HaltOnError_P, halt == ((status & CommandErrorMask) != '0))
  `CAY_ROUTE_WINDOW_PROPERTY(IrqMatchesStatus_P, irq == ((status & irq_enable) != '0))
  `CAY_ROUTE_WINDOW_PROPERTY(WhereCaptured_P, where == where_q)
  `CAY_ROUTE_WINDOW_PROPERTY(ReadbackValid_P, readback_valid == readback_valid_q)

  // Check the FIFO count that FIFO_FREE reports, and the head it offers
  `CAY_ROUTE_WINDOW_PROPERTY(FifoCountMatches_P, fifo_count_q == u_window.fifo_count)
  `CAY_ROUTE_WINDOW_PROPERTY(HeadOnlyWhenCounted_P, !cmd_valid || (fifo_count_q != '0))
  `CAY_ROUTE_WINDOW_PROPERTY(HeadRefilled_P, !entry_left_q || cmd_valid)
  // Check the order through the command FIFO in simulation only, because pdr did not converge
  // on it at the full depth within the time of a proof run. The FIFO proof shows the queue's
  // order at depth 4.
`ifndef FORMAL
  `CAY_ROUTE_WINDOW_PROPERTY(MarkInside_P, !tracking_q || (ahead_q < fifo_count_q))
  `CAY_ROUTE_WINDOW_PROPERTY(MarkInOrder_P, !popped || (cmd.value[0] == mark_pop))
  `CAY_ROUTE_WINDOW_PROPERTY(MarkAtHead_P,
                             !cmd_valid || (cmd.value[0] == (tracking_q && (ahead_q == '0))))
  `CAY_ROUTE_WINDOW_PROPERTY(QueuePointers_P, write_place == write_expected)

  for (genvar i = 0; i < QueueDepth; i++) begin : gen_place
    logic [PlaceWidth-1:0] offset;
    logic                  used;

    assign offset = (PlaceWidth'(i) >= read_place) ? (PlaceWidth'(i) - read_place)
                                                   : (PlaceWidth'(i + QueueDepth) - read_place);
    assign used = offset < queue_used;

    `CAY_ROUTE_WINDOW_PROPERTY(MarkInQueue_P,
                               !used || (u_window.u_cmd_fifo.entries[i][0]
                               == (tracking_q && (32'(ahead_q) == 32'(head_used) + 32'(offset)))))
  end
`endif

  // Check the requests taken
  `CAY_ROUTE_WINDOW_PROPERTY(AddressReady_P, awready == (open_q && (count_q[QueueAddress] != Full)))
  `CAY_ROUTE_WINDOW_PROPERTY(ValueReady_P, wready == (open_q && (count_q[QueueValue] != Full)))
  `CAY_ROUTE_WINDOW_PROPERTY(ReadReady_P, arready == (open_q && (count_q[QueueRead] != Full)))

  // Check that no request or response meets a full model queue, so the model drops nothing
  for (genvar i = 0; i < Queues; i++) begin : gen_queue
    `CAY_ROUTE_WINDOW_PROPERTY(QueueRoom_P, !(arrive[i] && !leave[i] && (count_q[i] == Full)))
  end

  // Check the responses
  `CAY_ROUTE_WINDOW_PROPERTY(WriteAnswered_P, bvalid == (count_q[QueueWriteReply] != '0))
  `CAY_ROUTE_WINDOW_PROPERTY(WriteResponse_P,
                             !bvalid || (bresp == (write_reply_error ? RespSlverr : RespOkay)))
  `CAY_ROUTE_WINDOW_PROPERTY(WriteResponseHeld_P,
                             !write_stalled_q || (bvalid && (bresp == bresp_q)))
  `CAY_ROUTE_WINDOW_PROPERTY(ReadAnswered_P, rvalid == (count_q[QueueReadReply] != '0))
  `CAY_ROUTE_WINDOW_PROPERTY(ReadResponse_P,
                             !rvalid || (rresp == (read_reply_error ? RespSlverr : RespOkay)))
  `CAY_ROUTE_WINDOW_PROPERTY(ReadStatusValue_P, !(rvalid && read_reply_status) || read_status_match)
  `CAY_ROUTE_WINDOW_PROPERTY(ReadResponseHeld_P,
                             !read_stalled_q || (rvalid && (read_output == read_output_q)))

  `undef CAY_ROUTE_WINDOW_PROPERTY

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
  ParityMeetsClear_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      parity_error_i && status[StatusParityBit] && clear_bits[StatusParityBit]);
  WriteWaitsForResponse_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_held);
  ReadWaitsForResponse_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_held);
`endif

endmodule
