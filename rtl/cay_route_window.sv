// Route register window

`include "cay_assert.svh"

module cay_route_window
  import cay_route_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic                    s_axi_awvalid_i,
    output logic                    s_axi_awready_o,
    input  logic [AxiAddrWidth-1:0] s_axi_awaddr_i,
    input  logic [AxiProtWidth-1:0] s_axi_awprot_i,
    input  logic                    s_axi_wvalid_i,
    output logic                    s_axi_wready_o,
    input  logic [AxiDataWidth-1:0] s_axi_wdata_i,
    input  logic [AxiStrbWidth-1:0] s_axi_wstrb_i,
    output logic                    s_axi_bvalid_o,
    input  logic                    s_axi_bready_i,
    output logic [AxiRespWidth-1:0] s_axi_bresp_o,
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    input  logic [AxiAddrWidth-1:0] s_axi_araddr_i,
    input  logic [AxiProtWidth-1:0] s_axi_arprot_i,
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i,
    output logic [AxiDataWidth-1:0] s_axi_rdata_o,
    output logic [AxiRespWidth-1:0] s_axi_rresp_o,

    output logic irq_o,

    // Command FIFO to the engine
    output logic                  cmd_valid_o,
    output cay_route_fifo_entry_t cmd_o,
    input  logic                  cmd_pop_i,
    output logic                  halt_o,
    output logic                  flush_o,

    // Engine state
    input cay_route_cmd_errors_t errors_i,
    input logic                  engine_busy_i,
    input logic                  init_done_i,

    // Read-back registers in the engine
    input  logic                             readback_done_i,
    output logic [StagingWordIndexWidth-1:0] readback_word_o,
    input  logic [             RegWidth-1:0] readback_data_i,

    // Counters and parity errors of the result unit
    input logic             [CounterWidth-1:0] lookups_i,
    input logic             [CounterWidth-1:0] parity_count_i,
    input logic                                parity_error_i,
    input cay_route_where_t                    parity_where_i
);

  localparam int unsigned QueueDepth = CmdFifoDepth - 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned FifoCountWidth = $clog2(CmdFifoDepth + 1);
  localparam int unsigned EntryWidth = $bits(cay_route_fifo_entry_t);
  localparam int unsigned WordWidth = StagingWordIndexWidth;
  localparam int unsigned PageLsb = WordWidth + 2;

  localparam logic [AxiRespWidth-1:0] RespOkay = 2'b00;
  localparam logic [AxiRespWidth-1:0] RespSlverr = 2'b10;

  // Name the read selects
  localparam int unsigned SelectId = 0;
  localparam int unsigned SelectVersion = 1;
  localparam int unsigned SelectEngine = 2;
  localparam int unsigned SelectStatus = 3;
  localparam int unsigned SelectIrqEnable = 4;
  localparam int unsigned SelectFifoFree = 5;
  localparam int unsigned SelectLookups = 6;
  localparam int unsigned SelectParityCount = 7;
  localparam int unsigned SelectParityWhere = 8;
  localparam int unsigned SelectReadback = 9;
  localparam int unsigned SelectCount = 10;

  // Buffer entries: decoded write flags and word, decoded read select and word
  localparam int unsigned AddressEntryWidth = 5 + WordWidth;
  localparam int unsigned ReadEntryWidth = 1 + SelectCount + WordWidth;
  localparam int unsigned ReadResponseWidth = AxiRespWidth + AxiDataWidth;

  localparam int unsigned PageWidth = AxiAddrWidth - PageLsb;
  localparam logic [PageWidth-1:0] DataPage = RegDataBase[AxiAddrWidth-1:PageLsb];
  localparam logic [PageWidth-1:0] ReadbackPage = RegReadbackBase[AxiAddrWidth-1:PageLsb];

  // Match an aligned word of the DATA or READBACK page
  function automatic logic page_hit(logic [PageWidth-1:0] page, logic [1:0] byte_offset,
                                    logic [PageWidth-1:0] base);
    return (page == base) && (byte_offset == 2'b00);
  endfunction

  logic                                          address_valid;
  logic                  [AddressEntryWidth-1:0] address_capture;
  logic                  [AddressEntryWidth-1:0] address_entry;
  logic                  [     AxiDataWidth-1:0] write_value;
  logic                                          value_valid;
  logic                                          write_room;
  logic                                          write_execute;
  logic                  [     AxiRespWidth-1:0] write_resp;
  logic                  [   ReadEntryWidth-1:0] read_capture;
  logic                  [   ReadEntryWidth-1:0] read_entry;
  logic                                          read_valid;
  logic                                          read_room;
  logic                                          read_execute;
  logic                  [ReadResponseWidth-1:0] read_response;
  logic                  [ReadResponseWidth-1:0] read_reply;

  logic                  [      StatusWidth-1:0] status_q;
  logic                  [      StatusWidth-1:0] status_d;
  logic                  [      StatusWidth-1:0] status_set;
  logic                  [      StatusWidth-1:0] status_clear;
  logic                  [      StatusWidth-1:0] irq_enable_q;
  logic                  [      StatusWidth-1:0] irq_enable_d;
  logic                                          irq_q;
  logic                                          readback_valid_q;
  cay_route_where_t                              where_q;

  logic                                          fifo_push;
  logic                                          fifo_full;
  logic                                          fifo_empty;
  logic                  [   FifoCountWidth-1:0] fifo_count;
  logic                                          queue_pop;
  logic                                          queue_full;
  logic                                          queue_empty;
  logic                  [  QueueCountWidth-1:0] queue_count;
  logic                  [       EntryWidth-1:0] queue_data;
  logic                                          head_free;
  logic                                          head_valid_q;
  cay_route_fifo_entry_t                         head_q;
  cay_route_fifo_entry_t                         push_entry;

  // Decode the write address on capture
  logic                                          decode_status;
  logic                                          decode_irq_enable;
  logic                                          decode_cmd;
  logic                                          decode_data;
  logic                                          decode_readonly;
  logic                                          decode_error;

  always_comb begin
    decode_status     = 1'b0;
    decode_irq_enable = 1'b0;
    decode_cmd        = 1'b0;
    decode_readonly   = 1'b0;
    unique case (s_axi_awaddr_i)
      RegStatus: decode_status = 1'b1;
      RegIrqEnable: decode_irq_enable = 1'b1;
      RegCmd: decode_cmd = 1'b1;
      RegId, RegVersion, RegEngine, RegFifoFree, RegLookups, RegParityCount, RegParityWhere: begin
        decode_readonly = 1'b1;
      end
      default: ;
    endcase
    decode_data = page_hit(s_axi_awaddr_i[AxiAddrWidth-1:PageLsb], s_axi_awaddr_i[1:0], DataPage);
    if (page_hit(s_axi_awaddr_i[AxiAddrWidth-1:PageLsb], s_axi_awaddr_i[1:0], ReadbackPage)) begin
      decode_readonly = 1'b1;
    end
  end

  assign decode_error = decode_readonly
                     || !(decode_status || decode_irq_enable || decode_cmd || decode_data);
  assign address_capture = {
    decode_status,
    decode_irq_enable,
    decode_cmd,
    decode_data,
    decode_error,
    s_axi_awaddr_i[2+:WordWidth]
  };

  // Buffer the write address and data apart
  cay_axi_buffer #(
      .Width(AddressEntryWidth)
  ) u_address_buffer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(init_done_i),
      .valid_i (s_axi_awvalid_i),
      .ready_o (s_axi_awready_o),
      .data_i  (address_capture),
      .valid_o (address_valid),
      .ready_i (write_execute),
      .data_o  (address_entry)
  );

  cay_axi_buffer #(
      .Width(AxiDataWidth)
  ) u_value_buffer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(init_done_i),
      .valid_i (s_axi_wvalid_i),
      .ready_o (s_axi_wready_o),
      .data_i  (s_axi_wdata_i),
      .valid_o (value_valid),
      .ready_i (write_execute),
      .data_o  (write_value)
  );

  // Execute the write at both heads while the response buffer has room
  logic                          write_status;
  logic                          write_irq_enable;
  logic                          write_cmd;
  logic                          write_data;
  logic                          write_error;
  logic          [WordWidth-1:0] write_word;
  logic                          push_dropped;
  logic                          read_pushed;
  cay_route_op_e                 write_opcode;

  assign {write_status, write_irq_enable, write_cmd, write_data, write_error, write_word} =
      address_entry;
  assign write_execute = address_valid && value_valid && write_room;
  assign write_opcode = cay_route_op_e'(write_value[OpcodeWidth-1:0]);

  assign fifo_push = write_execute && (write_cmd || write_data) && !fifo_full;
  assign push_dropped = write_execute && (write_cmd || write_data) && fifo_full;

  // Flush only when a set command error is cleared, so that a clear of bits that are already
  // low never drops an update that is being queued.
  assign flush_o = write_execute && write_status
                && (|(write_value[StatusWidth-1:0] & status_q & CommandErrorMask));
  assign write_resp = (write_error || push_dropped) ? RespSlverr : RespOkay;

  // Clear read-back valid on a dropped READ too, so the host never takes older data for its own
  assign read_pushed = write_execute && write_cmd
                    && ((write_opcode == OpReadBucket) || (write_opcode == OpReadVrf));

  always_comb begin
    push_entry.is_data = write_data;
    push_entry.word    = write_data ? write_word : '0;
    push_entry.value   = write_value;
  end

  // Queue one place short of the FIFO depth, and a head register for the last place. The head
  // register keeps the queue's read mux out of the engine's decode path.
  cay_fifo #(
      .Depth(QueueDepth),
      .Width(EntryWidth)
  ) u_cmd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_o),
      .push_i (fifo_push),
      .data_i (push_entry),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_data),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  // Refill the head whenever it is empty or being popped
  assign head_free = !head_valid_q || cmd_pop_i;
  assign queue_pop = head_free && !queue_empty && !flush_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (flush_o) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= !queue_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      head_q <= cay_route_fifo_entry_t'(queue_data);
    end
  end

  // Count places in the queue and the head together
  assign fifo_count  = FifoCountWidth'(queue_count) + FifoCountWidth'(head_valid_q);
  assign fifo_full   = (fifo_count == FifoCountWidth'(CmdFifoDepth));
  assign fifo_empty  = (fifo_count == '0);
  assign cmd_valid_o = head_valid_q;
  assign cmd_o       = head_q;

  // Queue the write response
  cay_axi_buffer #(
      .Width(AxiRespWidth)
  ) u_write_response (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .valid_i (write_execute),
      .ready_o (write_room),
      .data_i  (write_resp),
      .valid_o (s_axi_bvalid_o),
      .ready_i (s_axi_bready_i),
      .data_o  (s_axi_bresp_o)
  );

  // Set and clear status, a set wins
  always_comb begin
    status_set = '0;
    status_set[StatusOverflowBit] = push_dropped;
    status_set[StatusInvalidCommandBit] = errors_i.invalid_command;
    status_set[StatusRangeBit] = errors_i.range;
    status_set[StatusInvalidBucketBit] = errors_i.invalid_bucket;
    status_set[StatusDiscardedBit] = errors_i.discarded;
    status_set[StatusParityBit] = parity_error_i;
    status_clear = (write_execute && write_status) ? write_value[StatusWidth-1:0] : '0;
    status_d = (status_q & ~status_clear) | status_set;
    irq_enable_d = irq_enable_q;
    if (write_execute && write_irq_enable) begin
      irq_enable_d = write_value[StatusWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q     <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      status_q     <= status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(status_d & irq_enable_d);
    end
  end

  assign halt_o = |(status_q & CommandErrorMask);
  assign irq_o  = irq_q;

  // Capture the first parity error while the bit is clear, and one that meets its clear
  logic where_capture;

  assign where_capture = parity_error_i
                      && (!status_q[StatusParityBit] || status_clear[StatusParityBit]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      where_q <= '0;
    end else if (where_capture) begin
      where_q <= parity_where_i;
    end
  end

  // Track read-back valid, a READ push wins over the set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_valid_q <= 1'b0;
    end else if (read_pushed) begin
      readback_valid_q <= 1'b0;
    end else if (readback_done_i) begin
      readback_valid_q <= 1'b1;
    end
  end

  // Decode the read address on capture
  logic [SelectCount-1:0] decode_select;
  logic                   decode_read_error;

  always_comb begin
    decode_select     = '0;
    decode_read_error = 1'b0;
    unique case (s_axi_araddr_i)
      RegId: decode_select[SelectId] = 1'b1;
      RegVersion: decode_select[SelectVersion] = 1'b1;
      RegEngine: decode_select[SelectEngine] = 1'b1;
      RegStatus: decode_select[SelectStatus] = 1'b1;
      RegIrqEnable: decode_select[SelectIrqEnable] = 1'b1;
      RegFifoFree: decode_select[SelectFifoFree] = 1'b1;
      RegCmd: ;
      RegLookups: decode_select[SelectLookups] = 1'b1;
      RegParityCount: decode_select[SelectParityCount] = 1'b1;
      RegParityWhere: decode_select[SelectParityWhere] = 1'b1;
      default: begin
        if (page_hit(
                s_axi_araddr_i[AxiAddrWidth-1:PageLsb], s_axi_araddr_i[1:0], ReadbackPage
            )) begin
          decode_select[SelectReadback] = 1'b1;
        end else if (!page_hit(
                s_axi_araddr_i[AxiAddrWidth-1:PageLsb], s_axi_araddr_i[1:0], DataPage
            )) begin
          decode_read_error = 1'b1;
        end
      end
    endcase
  end

  assign read_capture = {decode_read_error, decode_select, s_axi_araddr_i[2+:WordWidth]};

  cay_axi_buffer #(
      .Width(ReadEntryWidth)
  ) u_read_buffer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(init_done_i),
      .valid_i (s_axi_arvalid_i),
      .ready_o (s_axi_arready_o),
      .data_i  (read_capture),
      .valid_o (read_valid),
      .ready_i (read_execute),
      .data_o  (read_entry)
  );

  // Execute the read at the head while the response buffer has room
  logic                    read_error;
  logic [ SelectCount-1:0] read_select;
  logic [   WordWidth-1:0] read_word;
  logic [AxiDataWidth-1:0] read_data;
  logic [AxiDataWidth-1:0] engine_word;
  logic [AxiDataWidth-1:0] where_word;

  assign {read_error, read_select, read_word} = read_entry;
  assign read_execute    = read_valid && read_room;
  assign readback_word_o = read_word;

  // Select the registers as they stand at the start of the cycle
  always_comb begin
    engine_word = '0;
    engine_word[EngineBusyBit] = !fifo_empty || engine_busy_i;
    engine_word[EngineInitDoneBit] = init_done_i;
    engine_word[EngineReadbackValidBit] = readback_valid_q;
    where_word = '0;
    where_word[0+:BucketIndexWidth] = where_q.index;
    where_word[16+:$bits(cay_route_table_e)] = where_q.target;
  end

  always_comb begin
    read_data = '0;
    if (read_select[SelectId]) read_data = read_data | IdValue;
    if (read_select[SelectVersion]) read_data = read_data | VersionValue;
    if (read_select[SelectEngine]) read_data = read_data | engine_word;
    if (read_select[SelectStatus]) read_data = read_data | AxiDataWidth'(status_q);
    if (read_select[SelectIrqEnable]) read_data = read_data | AxiDataWidth'(irq_enable_q);
    if (read_select[SelectFifoFree]) begin
      read_data = read_data | (AxiDataWidth'(CmdFifoDepth) - AxiDataWidth'(fifo_count));
    end
    if (read_select[SelectLookups]) read_data = read_data | lookups_i;
    if (read_select[SelectParityCount]) read_data = read_data | parity_count_i;
    if (read_select[SelectParityWhere]) read_data = read_data | where_word;
    if (read_select[SelectReadback]) read_data = read_data | readback_data_i;
  end

  assign read_response = {read_error ? RespSlverr : RespOkay, read_data};

  // Queue the read response
  cay_axi_buffer #(
      .Width(ReadResponseWidth)
  ) u_read_response (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .valid_i (read_execute),
      .ready_o (read_room),
      .data_i  (read_response),
      .valid_o (s_axi_rvalid_o),
      .ready_i (s_axi_rready_i),
      .data_o  (read_reply)
  );

  assign {s_axi_rresp_o, s_axi_rdata_o} = read_reply;

  // Ignore protection and byte strobes, every write writes the whole word
  logic unused_axi;
  assign unused_axi = ^{s_axi_awprot_i, s_axi_arprot_i, s_axi_wstrb_i};

  // Check the AXI handshakes
  `CAY_ASSERT(NoReadyBeforeInit_A,
              !init_done_i |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o)
  `CAY_ASSERT(BResponseHeld_A, s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable
                               (s_axi_bresp_o))
  `CAY_ASSERT(RResponseHeld_A, s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable
                               ({s_axi_rresp_o, s_axi_rdata_o}))
  `CAY_ASSERT(WriteFollowsResponse_A, write_execute |=> s_axi_bvalid_o)
  `CAY_ASSERT(ReadFollowsResponse_A, read_execute |=> s_axi_rvalid_o)
  `CAY_ASSERT_KNOWN(AxiOutputsKnown_A, {s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o,
                                        s_axi_arready_o, s_axi_rvalid_o})
  `CAY_ASSERT_KNOWN(ResponsesKnown_A, {s_axi_bvalid_o ? s_axi_bresp_o : '0,
                                       s_axi_rvalid_o ? {s_axi_rresp_o, s_axi_rdata_o} : '0})

`ifndef SYNTHESIS
  // Count writes and reads accepted and not yet answered. A write is accepted with the later of
  // its AW and W handshakes.
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic write_accepted;
  int   address_lead_q;
  int   writes_open_q;
  int   reads_open_q;

  assign aw_fire = s_axi_awvalid_i && s_axi_awready_o;
  assign w_fire = s_axi_wvalid_i && s_axi_wready_o;
  assign ar_fire = s_axi_arvalid_i && s_axi_arready_o;
  assign write_accepted = (aw_fire && w_fire) || (aw_fire && (address_lead_q < 0))
                       || (w_fire && (address_lead_q > 0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_lead_q <= 0;
      writes_open_q  <= 0;
      reads_open_q   <= 0;
    end else begin
      address_lead_q <= address_lead_q + int'(aw_fire) - int'(w_fire);
      writes_open_q  <= writes_open_q + int'(write_accepted)
                     - int'(s_axi_bvalid_o && s_axi_bready_i);
      reads_open_q <= reads_open_q + int'(ar_fire) - int'(s_axi_rvalid_o && s_axi_rready_i);
    end
  end

  // Check that every accepted request gets exactly one response
  `CAY_ASSERT(AddressLeadBounded_A, (address_lead_q >= -2) && (address_lead_q <= 2))
  `CAY_ASSERT(WritesOpenBounded_A, (writes_open_q >= 0) && (writes_open_q <= 4))
  `CAY_ASSERT(ReadsOpenBounded_A, (reads_open_q >= 0) && (reads_open_q <= 4))
  `CAY_ASSERT(NoWriteResponseExtra_A, s_axi_bvalid_o |-> writes_open_q > 0)
  `CAY_ASSERT(NoReadResponseExtra_A, s_axi_rvalid_o |-> reads_open_q > 0)
  `CAY_ASSERT(WriteAnswered_A, (writes_open_q > 0) && !s_axi_bvalid_o |=> s_axi_bvalid_o)
  `CAY_ASSERT(ReadAnswered_A, (reads_open_q > 0) && !s_axi_rvalid_o |=> s_axi_rvalid_o)
`endif

  // Check the command FIFO
  `CAY_ASSERT(PopNeedsEntry_A, cmd_pop_i |-> cmd_valid_o)
  `CAY_ASSERT(HeadRefilled_A, !head_valid_q && !queue_empty && !flush_o |=> head_valid_q)
  `CAY_ASSERT_KNOWN(HeadKnown_A, head_valid_q ? head_q : '0)
  `CAY_ASSERT(NoPushWhenFull_A, fifo_push |-> !fifo_full)
  `CAY_ASSERT(QueueFullNeedsPop_A, fifo_push && queue_full |-> queue_pop)
  `CAY_ASSERT(FlushNotWithPush_A, !(flush_o && fifo_push))
  `CAY_ASSERT(FlushEmpties_A, flush_o |=> fifo_empty)
  `CAY_ASSERT(FlushNeedsHalt_A, flush_o |-> halt_o)
  `CAY_ASSERT(CountInRange_A, fifo_count <= FifoCountWidth'(CmdFifoDepth))

  // Check status, interrupt and parity location
  `CAY_ASSERT(HaltFollowsStatus_A, halt_o == |(status_q & CommandErrorMask))
  `CAY_ASSERT(SetWins_A, |status_set |=> (status_q & $past(status_set)) == $past(status_set))
  `CAY_ASSERT(StatusSticky_A, !(write_execute && write_status) |=> ($past(status_q)
                              & ~status_q) == '0)
  `CAY_ASSERT(IrqFollowsStatus_A, irq_o == |(status_q & irq_enable_q))
  `CAY_ASSERT(WhereOnSet_A, where_capture |=> where_q == $past(parity_where_i))
  `CAY_ASSERT(WhereHeldWhileSet_A,
              status_q[StatusParityBit] && !status_clear[StatusParityBit] |=> $stable(where_q))
  `CAY_ASSERT(ReadbackClearWins_A, read_pushed |=> !readback_valid_q)

  `CAY_COVER(DropWhenFull_C, push_dropped)
  `CAY_COVER(DropData_C, push_dropped && write_data)
  `CAY_COVER(ReadPushMeetsDone_C, read_pushed && readback_done_i)
  `CAY_COVER(SetMeetsClear_C, write_execute && write_status && |(status_set & status_clear))
  `CAY_COVER(ParityMeetsClear_C,
             parity_error_i && status_q[StatusParityBit] && status_clear[StatusParityBit])
  `CAY_COVER(FlushBusy_C, flush_o && !fifo_empty)

endmodule
