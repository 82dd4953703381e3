// AXI4-Lite register window

`include "cay_assert.svh"

module cay_reg_window
  import cay_acl_pkg::*;
#(
    parameter bit SrcTrieEn   = 1'b1,
    parameter bit PortRangeEn = 1'b1,
    parameter bit CountersEn  = 1'b1
) (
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

    // Command FIFO to the engine
    output logic           cmd_valid_o,
    input  logic           cmd_ready_i,
    output cay_cmd_entry_t cmd_o,
    output logic           halt_o,
    output logic           flush_o,

    // Engine and pipeline state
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

    // Read-back returns of the units
    input logic                rd_valid_i,
    input logic [ReadBits-1:0] rd_data_i,

    output logic irq_o
);

  localparam int unsigned QueueDepth = CmdFifoDepth - 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned FifoCountWidth = $clog2(CmdFifoDepth + 1);
  localparam int unsigned EntryWidth = $bits(cay_cmd_entry_t);
  localparam int unsigned WordWidth = StagingWordIndexWidth;
  localparam int unsigned RespWidth = AxiRespWidth;
  // READs in the FIFO, and READs started and not yet captured: each at most the FIFO depth,
  // because fewer slots than that fit in the pipeline's latency
  localparam int unsigned ReadCountWidth = $clog2(CmdFifoDepth + 1);

  // Split an address into page, word and byte
  localparam int unsigned ByteOffsetWidth = $clog2(AxiStrbWidth);
  localparam int unsigned PageLsb = ByteOffsetWidth + WordWidth;
  localparam int unsigned PageWidth = AxiAddrWidth - PageLsb;

  // Name the register offsets
  localparam logic [AxiAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [AxiAddrWidth-1:0] AddrVersion = 12'h004;
  localparam logic [AxiAddrWidth-1:0] AddrBuild = 12'h008;
  localparam logic [AxiAddrWidth-1:0] AddrEngine = 12'h00C;
  localparam logic [AxiAddrWidth-1:0] AddrStatus = 12'h010;
  localparam logic [AxiAddrWidth-1:0] AddrIrqEnable = 12'h014;
  localparam logic [AxiAddrWidth-1:0] AddrFifoFree = 12'h018;
  localparam logic [AxiAddrWidth-1:0] AddrCmd = 12'h01C;
  localparam logic [AxiAddrWidth-1:0] AddrLookups = 12'h020;
  localparam logic [AxiAddrWidth-1:0] AddrBanks = 12'h024;
  localparam logic [PageWidth-1:0] PageData = PageWidth'(1);
  localparam logic [PageWidth-1:0] PageReadback = PageWidth'(2);

  localparam logic [RespWidth-1:0] RespOkay = 2'b00;
  localparam logic [RespWidth-1:0] RespSlverr = 2'b10;

  // Name the read selects
  localparam int unsigned SelectId = 0;
  localparam int unsigned SelectVersion = 1;
  localparam int unsigned SelectBuild = 2;
  localparam int unsigned SelectEngine = 3;
  localparam int unsigned SelectStatus = 4;
  localparam int unsigned SelectIrqEnable = 5;
  localparam int unsigned SelectFifoFree = 6;
  localparam int unsigned SelectLookups = 7;
  localparam int unsigned SelectBanks = 8;
  localparam int unsigned SelectReadback = 9;
  localparam int unsigned SelectCount = 10;

  // Buffer entries: decoded write flags and word, decoded read select and word
  localparam int unsigned WriteFlagCount = 5;
  localparam int unsigned AddressEntryWidth = WriteFlagCount + WordWidth;
  localparam int unsigned ReadEntryWidth = 1 + SelectCount + WordWidth;
  localparam int unsigned ReadResponseWidth = RespWidth + AxiDataWidth;

  // Match a word of the DATA or READBACK page
  function automatic logic word_page_hit(logic [AxiAddrWidth-1:0] addr, logic [PageWidth-1:0] page);
    return (addr[PageLsb+:PageWidth] == page) && (addr[ByteOffsetWidth-1:0] == '0)
        && (32'(addr[ByteOffsetWidth+:WordWidth]) < StagingWords);
  endfunction

  logic                                                 open_q;

  logic           [AddressEntryWidth-1:0]               address_capture;
  logic           [AddressEntryWidth-1:0]               address_entry;
  logic                                                 address_valid;
  logic           [     AxiDataWidth-1:0]               write_value;
  logic                                                 value_valid;
  logic                                                 write_room;
  logic                                                 write_execute;
  logic           [        RespWidth-1:0]               write_resp;
  logic           [   ReadEntryWidth-1:0]               read_capture;
  logic           [   ReadEntryWidth-1:0]               read_entry;
  logic                                                 read_valid;
  logic                                                 read_room;
  logic                                                 read_execute;
  logic           [ReadResponseWidth-1:0]               read_response;

  cay_status_t                                          status_q;
  cay_status_t                                          status_d;
  cay_status_t                                          status_set;
  cay_status_t                                          status_clear;
  logic           [      StatusWidth-1:0]               irq_enable_q;
  logic           [      StatusWidth-1:0]               irq_enable_d;
  logic                                                 irq_q;
  logic                                                 readback_valid_q;
  logic                                                 readback_set_q;
  logic                                                 readback_last;
  logic           [   ReadCountWidth-1:0]               reads_queued_q;
  logic           [   ReadCountWidth-1:0]               reads_issued_q;
  logic                                                 read_popped_q;
  logic                                                 read_lost_q;
  logic           [         ReadBits-1:0]               readback_q;
  logic           [         RegWidth-1:0]               lookups_q;
  logic           [         RegWidth-1:0]               banks_q;

  logic                                                 fifo_push;
  logic                                                 fifo_full;
  logic                                                 fifo_empty;
  logic           [   FifoCountWidth-1:0]               fifo_count;
  logic                                                 queue_pop;
  logic                                                 queue_full;
  logic                                                 queue_empty;
  logic           [  QueueCountWidth-1:0]               queue_count;
  logic           [       EntryWidth-1:0]               queue_data;
  logic                                                 head_free;
  logic                                                 head_valid_q;
  cay_cmd_entry_t                                       head_q;
  cay_cmd_entry_t                                       push_entry;
  logic           [     StagingWords-1:0][RegWidth-1:0] readback_words;

  // Open the window one cycle after init, together with the registered key ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= init_done_i;
    end
  end

  // Decode the write address on capture
  logic decode_status;
  logic decode_irq_enable;
  logic decode_cmd;
  logic decode_data;
  logic decode_readonly;
  logic decode_error;

  always_comb begin
    decode_status     = 1'b0;
    decode_irq_enable = 1'b0;
    decode_cmd        = 1'b0;
    decode_readonly   = 1'b0;
    unique case (s_axi_awaddr_i)
      AddrStatus: decode_status = 1'b1;
      AddrIrqEnable: decode_irq_enable = 1'b1;
      AddrCmd: decode_cmd = 1'b1;
      AddrId, AddrVersion, AddrBuild, AddrEngine, AddrFifoFree, AddrLookups, AddrBanks: begin
        decode_readonly = 1'b1;
      end
      default: ;
    endcase
    decode_data = word_page_hit(s_axi_awaddr_i, PageData);
    if (word_page_hit(s_axi_awaddr_i, PageReadback)) begin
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
    s_axi_awaddr_i[ByteOffsetWidth+:WordWidth]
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
  logic                 write_status;
  logic                 write_irq_enable;
  logic                 write_cmd;
  logic                 write_data;
  logic                 write_error;
  logic [WordWidth-1:0] write_word;
  logic                 push_dropped;
  logic                 read_pushed;
  logic                 read_queued;
  logic                 read_taken;
  logic                 read_discarded;
  logic                 read_started;
  logic                 read_flushed;

  assign {write_status, write_irq_enable, write_cmd, write_data, write_error, write_word} =
      address_entry;
  assign write_execute = address_valid && value_valid && write_room;

  assign fifo_push = write_execute && (write_cmd || write_data) && !fifo_full;
  assign push_dropped = write_execute && (write_cmd || write_data) && fifo_full;
  // Flush only when a set command error is cleared. A clear of bits that are
  // already low must not drop an update that is being queued.
  assign flush_o = write_execute && write_status
                && (|(write_value[StatusWidth-1:0] & status_q & CommandErrorMask));
  assign write_resp = (write_error || push_dropped) ? RespSlverr : RespOkay;

  // Clear the read-back valid bit on a READ that is dropped too, so the host never takes the
  // previous READ's data for its own.
  assign read_pushed = write_execute && write_cmd && (write_value[OpcodeWidth-1:0] == OpRead);
  assign read_queued = read_pushed && !fifo_full;

  // Build the FIFO entry
  always_comb begin
    push_entry.kind    = write_data ? EntryData : EntryCommand;
    push_entry.word    = write_data ? write_word : '0;
    push_entry.payload = write_value;
  end

  // Queue one place short of the FIFO depth, and a head register for the last place. The head
  // register keeps the 64-way read mux out of the engine's decode path.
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
  assign head_free = !head_valid_q || cmd_ready_i;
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
      head_q <= cay_cmd_entry_t'(queue_data);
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
      .Width(RespWidth)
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
    status_set.overflow = push_dropped;
    status_set.invalid = err_invalid_i;
    status_set.range = err_range_i;
    status_set.discarded = err_discarded_i;
    status_set.epoch_fault = epoch_fault_i;
    status_clear = (write_execute && write_status) ? write_value[StatusWidth-1:0] : '0;
    status_d = (status_q & ~status_clear) | status_set;
    irq_enable_d = (write_execute && write_irq_enable) ? write_value[StatusWidth-1:0] : irq_enable_q;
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

  // Capture read-back data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_q     <= '0;
      readback_set_q <= 1'b0;
    end else begin
      readback_set_q <= rd_valid_i;
      if (rd_valid_i) begin
        readback_q <= rd_data_i;
      end
    end
  end

  // Follow every READ queued until its data is captured or it is lost. The engine reports an
  // error in the cycle after it takes an entry that starts no slot, so a READ taken in one cycle
  // has started its slot when no error comes in the next. A flush empties the FIFO.
  assign read_taken = cmd_valid_o && cmd_ready_i && (head_q.kind == EntryCommand)
                   && (head_q.payload[OpcodeWidth-1:0] == OpRead);
  assign read_discarded = read_popped_q && (err_invalid_i || err_range_i || err_discarded_i);
  assign read_started = read_popped_q && !read_discarded;
  assign read_flushed = flush_o && (reads_queued_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_queued_q <= '0;
      reads_issued_q <= '0;
      read_popped_q  <= 1'b0;
      read_lost_q    <= 1'b0;
    end else begin
      if (flush_o) begin
        reads_queued_q <= '0;
      end else begin
        reads_queued_q <= reads_queued_q + ReadCountWidth'(read_queued)
                        - ReadCountWidth'(read_taken);
      end
      reads_issued_q <= reads_issued_q + ReadCountWidth'(read_started)
                      - ReadCountWidth'(rd_valid_i);
      read_popped_q <= read_taken;
      // A lost READ is the last one queued, because every entry behind it is lost as well
      if (read_queued) begin
        read_lost_q <= 1'b0;
      end else if (read_discarded || read_flushed) begin
        read_lost_q <= 1'b1;
      end
    end
  end

  // The capture is that of the last READ queued when no other READ is open and none was lost
  assign readback_last = (reads_queued_q == '0) && (reads_issued_q == '0) && !read_popped_q
                      && !read_lost_q;

  // Track read-back valid, a READ push wins over the set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_valid_q <= 1'b0;
    end else if (read_pushed) begin
      readback_valid_q <= 1'b0;
    end else if (readback_set_q && readback_last) begin
      readback_valid_q <= 1'b1;
    end
  end

  // Count lookups and banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q <= '0;
      banks_q   <= '0;
    end else if (lookup_i) begin
      lookups_q <= lookups_q + 1'b1;
      banks_q   <= banks_q + RegWidth'(lookup_banks_i);
    end
  end

  // Decode the read address on capture
  logic [SelectCount-1:0] decode_select;
  logic                   decode_read_error;

  always_comb begin
    decode_select     = '0;
    decode_read_error = 1'b0;
    unique case (s_axi_araddr_i)
      AddrId: decode_select[SelectId] = 1'b1;
      AddrVersion: decode_select[SelectVersion] = 1'b1;
      AddrBuild: decode_select[SelectBuild] = 1'b1;
      AddrEngine: decode_select[SelectEngine] = 1'b1;
      AddrStatus: decode_select[SelectStatus] = 1'b1;
      AddrIrqEnable: decode_select[SelectIrqEnable] = 1'b1;
      AddrFifoFree: decode_select[SelectFifoFree] = 1'b1;
      AddrCmd: ;
      AddrLookups: decode_select[SelectLookups] = 1'b1;
      AddrBanks: decode_select[SelectBanks] = 1'b1;
      default: begin
        if (word_page_hit(s_axi_araddr_i, PageReadback)) begin
          decode_select[SelectReadback] = 1'b1;
        end else if (!word_page_hit(s_axi_araddr_i, PageData)) begin
          decode_read_error = 1'b1;
        end
      end
    endcase
  end

  assign read_capture = {
    decode_read_error, decode_select, s_axi_araddr_i[ByteOffsetWidth+:WordWidth]
  };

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
  logic                   read_error;
  logic [SelectCount-1:0] read_select;
  logic [  WordWidth-1:0] read_word;
  logic [   RegWidth-1:0] read_data;
  logic [   RegWidth-1:0] build_word;
  logic [   RegWidth-1:0] engine_word;

  assign {read_error, read_select, read_word} = read_entry;
  assign read_execute = read_valid && read_room;

  // Select the registers as they stand at the start of the cycle
  assign readback_words = StagingBits'(readback_q);
  assign build_word = RegWidth'({CountersEn, PortRangeEn, SrcTrieEn});
  assign engine_word = RegWidth'({
    readback_valid_q, open_q, drain_pending_i, !fifo_empty || engine_busy_i, epoch_i
  });

  always_comb begin
    read_data = '0;
    if (read_select[SelectId]) read_data = read_data | IdValue;
    if (read_select[SelectVersion]) read_data = read_data | VersionValue;
    if (read_select[SelectBuild]) read_data = read_data | build_word;
    if (read_select[SelectEngine]) read_data = read_data | engine_word;
    if (read_select[SelectStatus]) read_data = read_data | RegWidth'(status_q);
    if (read_select[SelectIrqEnable]) read_data = read_data | RegWidth'(irq_enable_q);
    if (read_select[SelectFifoFree]) begin
      read_data = read_data | (RegWidth'(CmdFifoDepth) - RegWidth'(fifo_count));
    end
    if (read_select[SelectLookups]) read_data = read_data | lookups_q;
    if (read_select[SelectBanks]) read_data = read_data | banks_q;
    if (read_select[SelectReadback]) read_data = read_data | readback_words[read_word];
  end

  assign read_response = {read_error ? RespSlverr : RespOkay, read_data};

  // Queue the read response
  logic [ReadResponseWidth-1:0] read_reply;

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
              !open_q |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o)
  `CAY_ASSERT(BResponseHeld_A, s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable
                               (s_axi_bresp_o))
  `CAY_ASSERT(RResponseHeld_A, s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable
                               ({s_axi_rresp_o, s_axi_rdata_o}))
  `CAY_ASSERT(WriteFollowsResponse_A, write_execute |=> s_axi_bvalid_o)
  `CAY_ASSERT(ReadFollowsResponse_A, read_execute |=> s_axi_rvalid_o)
  `CAY_ASSERT_KNOWN(AxiOutputsKnown_A, {s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o,
                                        s_axi_arready_o, s_axi_rvalid_o})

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
  `CAY_ASSERT(PopNeedsEntry_A, cmd_ready_i |-> cmd_valid_o)
  `CAY_ASSERT(HeadRefilled_A, !head_valid_q && !queue_empty && !flush_o |=> head_valid_q)
  `CAY_ASSERT_KNOWN(HeadKnown_A, head_valid_q ? head_q : '0)
  `CAY_ASSERT(NoPushWhenFull_A, fifo_push |-> !fifo_full)
  `CAY_ASSERT(QueueFullNeedsPop_A, fifo_push && queue_full |-> queue_pop)
  `CAY_ASSERT(FlushNotWithPush_A, !(flush_o && fifo_push))
  `CAY_ASSERT(HaltFollowsStatus_A, halt_o == ((status_q & CommandErrorMask) != '0))

  // Check the read-back capture
  `CAY_ASSERT_KNOWN(ReadbackReturnKnown_A, rd_valid_i)
  `CAY_ASSERT(ReadbackCaptured_A, rd_valid_i |=> readback_q == $past(rd_data_i))
  `CAY_ASSERT(ReadbackValidSet_A,
              readback_set_q && readback_last && !read_pushed |=> readback_valid_q)
  `CAY_ASSERT(ReadbackValidOnlyLast_A,
              !readback_valid_q && !(readback_set_q && readback_last) |=> !readback_valid_q)
  `CAY_ASSERT(ReadsQueuedNoOverflow_A, read_queued |-> reads_queued_q != '1)
  `CAY_ASSERT(ReadsQueuedNoUnderflow_A, read_taken |-> reads_queued_q != '0)
  `CAY_ASSERT(ReadsIssuedNoOverflow_A, read_started |-> reads_issued_q != '1)
  `CAY_ASSERT(ReadsIssuedNoUnderflow_A, rd_valid_i |-> reads_issued_q != '0)
  `CAY_ASSERT(ReadsQueuedInFifo_A, 32'(reads_queued_q) <= 32'(fifo_count))

  `CAY_COVER(DropWhenFull_C, push_dropped)
  `CAY_COVER(ReadPushMeetsSet_C, read_pushed && readback_set_q)
  `CAY_COVER(CaptureNotLast_C, readback_set_q && !readback_last)
  `CAY_COVER(ReadDiscarded_C, read_discarded)
  `CAY_COVER(ReadFlushed_C, read_flushed)
  `CAY_COVER(SetMeetsClear_C, write_execute && write_status && |(status_set & status_clear))

endmodule
