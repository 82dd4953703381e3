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
    input  logic        s_axi_awvalid_i,
    output logic        s_axi_awready_o,
    input  logic [11:0] s_axi_awaddr_i,
    input  logic [ 2:0] s_axi_awprot_i,
    input  logic        s_axi_wvalid_i,
    output logic        s_axi_wready_o,
    input  logic [31:0] s_axi_wdata_i,
    input  logic [ 3:0] s_axi_wstrb_i,
    output logic        s_axi_bvalid_o,
    input  logic        s_axi_bready_i,
    output logic [ 1:0] s_axi_bresp_o,
    input  logic        s_axi_arvalid_i,
    output logic        s_axi_arready_o,
    input  logic [11:0] s_axi_araddr_i,
    input  logic [ 2:0] s_axi_arprot_i,
    output logic        s_axi_rvalid_o,
    input  logic        s_axi_rready_i,
    output logic [31:0] s_axi_rdata_o,
    output logic [ 1:0] s_axi_rresp_o,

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

  localparam int unsigned AxiAddrWidth = 12;
  localparam int unsigned QueueDepth = CmdFifoDepth - 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned FifoCountWidth = $clog2(CmdFifoDepth + 1);
  localparam int unsigned EntryWidth = $bits(cay_cmd_entry_t);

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
  localparam logic [3:0] PageData = 4'h1;
  localparam logic [3:0] PageReadback = 4'h2;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Match a word of the DATA or READBACK page
  function automatic logic word_page_hit(logic [AxiAddrWidth-1:0] addr, logic [3:0] page);
    return (addr[11:8] == page) && (addr[1:0] == 2'b00) && (32'(addr[7:2]) < StagingWords);
  endfunction

  logic                                       write_ready;
  logic                                       write_fire;
  logic                                       read_ready;
  logic                                       read_fire;
  logic                                       bvalid_q;
  logic           [                1:0]       bresp_q;
  logic                                       rvalid_q;
  logic           [                1:0]       rresp_q;
  logic           [               31:0]       rdata_q;

  cay_status_t                                status_q;
  cay_status_t                                status_d;
  cay_status_t                                status_set;
  cay_status_t                                status_clear;
  logic           [    StatusWidth-1:0]       irq_enable_q;
  logic           [    StatusWidth-1:0]       irq_enable_d;
  logic                                       irq_q;
  logic                                       readback_valid_q;
  logic                                       readback_set_q;
  logic           [       ReadBits-1:0]       readback_q;
  logic           [               31:0]       lookups_q;
  logic           [               31:0]       banks_q;

  logic                                       fifo_push;
  logic                                       fifo_full;
  logic                                       fifo_empty;
  logic           [ FifoCountWidth-1:0]       fifo_count;
  logic                                       queue_pop;
  logic                                       queue_full;
  logic                                       queue_empty;
  logic           [QueueCountWidth-1:0]       queue_count;
  logic           [     EntryWidth-1:0]       queue_data;
  logic                                       head_free;
  logic                                       head_valid_q;
  cay_cmd_entry_t                             head_q;
  cay_cmd_entry_t                             push_entry;
  logic           [   StagingWords-1:0][31:0] readback_words;

  // Decode the write address
  logic                                       write_status;
  logic                                       write_irq_enable;
  logic                                       write_cmd;
  logic                                       write_data;
  logic                                       write_readonly;
  logic                                       write_error;
  logic                                       push_dropped;
  logic                                       read_pushed;

  always_comb begin
    write_status     = 1'b0;
    write_irq_enable = 1'b0;
    write_cmd        = 1'b0;
    write_readonly   = 1'b0;
    unique case (s_axi_awaddr_i)
      AddrStatus: write_status = 1'b1;
      AddrIrqEnable: write_irq_enable = 1'b1;
      AddrCmd: write_cmd = 1'b1;
      AddrId, AddrVersion, AddrBuild, AddrEngine, AddrFifoFree, AddrLookups, AddrBanks: begin
        write_readonly = 1'b1;
      end
      default: ;
    endcase
    write_data = word_page_hit(s_axi_awaddr_i, PageData);
    if (word_page_hit(s_axi_awaddr_i, PageReadback)) begin
      write_readonly = 1'b1;
    end
  end

  logic open_q;

  // Open the window one cycle after init, together with the registered key ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= init_done_i;
    end
  end

  // Accept a write only with both channels valid and room for its response
  assign write_ready = open_q && (!bvalid_q || s_axi_bready_i);
  assign write_fire = write_ready && s_axi_awvalid_i && s_axi_wvalid_i;
  assign s_axi_awready_o = write_fire;
  assign s_axi_wready_o = write_fire;

  assign fifo_push = write_fire && (write_cmd || write_data) && !fifo_full;
  assign push_dropped = write_fire && (write_cmd || write_data) && fifo_full;
  assign write_error  = write_readonly || !(write_status || write_irq_enable || write_cmd
                                            || write_data);
  assign flush_o = write_fire && write_status && (|s_axi_wdata_i[StatusWidth-2:0]);

  // Clear the read-back valid bit on a READ that is dropped too, so the host never takes the
  // previous READ's data for its own.
  assign read_pushed = write_fire && write_cmd && (s_axi_wdata_i[2:0] == OpRead);

  // Build the FIFO entry
  always_comb begin
    push_entry.kind    = write_data ? EntryData : EntryCommand;
    push_entry.word    = write_data ? s_axi_awaddr_i[7:2] : '0;
    push_entry.payload = s_axi_wdata_i;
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

  // Return the write response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
    end else if (write_fire) begin
      bvalid_q <= 1'b1;
      bresp_q  <= (write_error || push_dropped) ? RespSlverr : RespOkay;
    end else if (s_axi_bready_i) begin
      bvalid_q <= 1'b0;
    end
  end

  // Set and clear status, a set wins
  always_comb begin
    status_set.overflow = push_dropped;
    status_set.invalid = err_invalid_i;
    status_set.range = err_range_i;
    status_set.discarded = err_discarded_i;
    status_set.epoch_fault = epoch_fault_i;
    status_clear = (write_fire && write_status) ? s_axi_wdata_i[StatusWidth-1:0] : '0;
    status_d = (status_q & ~status_clear) | status_set;
    irq_enable_d = (write_fire && write_irq_enable) ? s_axi_wdata_i[StatusWidth-1:0] : irq_enable_q;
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

  // Track read-back valid, a READ push wins over the set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_valid_q <= 1'b0;
    end else if (read_pushed) begin
      readback_valid_q <= 1'b0;
    end else if (readback_set_q) begin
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
      banks_q   <= banks_q + 32'(lookup_banks_i);
    end
  end

  // Decode the read address
  logic [31:0] read_data;
  logic [ 1:0] read_resp;
  logic [31:0] build_word;
  logic [31:0] engine_word;
  logic        read_readback;

  assign readback_words = StagingBits'(readback_q);
  assign build_word = {29'd0, CountersEn, PortRangeEn, SrcTrieEn};
  assign engine_word = {
    27'd0, readback_valid_q, open_q, drain_pending_i, !fifo_empty || engine_busy_i, epoch_i
  };
  assign read_readback = word_page_hit(s_axi_araddr_i, PageReadback);

  always_comb begin
    read_data = '0;
    read_resp = RespOkay;
    unique case (s_axi_araddr_i)
      AddrId: read_data = IdValue;
      AddrVersion: read_data = VersionValue;
      AddrBuild: read_data = build_word;
      AddrEngine: read_data = engine_word;
      AddrStatus: read_data = 32'(status_q);
      AddrIrqEnable: read_data = 32'(irq_enable_q);
      AddrFifoFree: read_data = 32'(CmdFifoDepth) - 32'(fifo_count);
      AddrCmd: ;
      AddrLookups: read_data = lookups_q;
      AddrBanks: read_data = banks_q;
      default: begin
        if (read_readback) begin
          read_data = readback_words[s_axi_araddr_i[7:2]];
        end else if (!word_page_hit(s_axi_araddr_i, PageData)) begin
          read_resp = RespSlverr;
        end
      end
    endcase
  end

  // Return the read response
  assign read_ready      = open_q && (!rvalid_q || s_axi_rready_i);
  assign read_fire       = read_ready && s_axi_arvalid_i;
  assign s_axi_arready_o = read_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rresp_q  <= RespOkay;
      rdata_q  <= '0;
    end else if (read_fire) begin
      rvalid_q <= 1'b1;
      rresp_q  <= read_resp;
      rdata_q  <= read_data;
    end else if (s_axi_rready_i) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bresp_o  = bresp_q;
  assign s_axi_rvalid_o = rvalid_q;
  assign s_axi_rresp_o  = rresp_q;
  assign s_axi_rdata_o  = rdata_q;

  // Ignore protection and byte strobes, every write writes the whole word
  logic unused_axi;
  assign unused_axi = ^{s_axi_awprot_i, s_axi_arprot_i, s_axi_wstrb_i};

  // Check the AXI handshakes
  `CAY_ASSERT(WriteChannelsTogether_A, s_axi_awready_o == s_axi_wready_o)
  `CAY_ASSERT(NoReadyBeforeInit_A, !open_q |-> !s_axi_awready_o && !s_axi_arready_o)
  `CAY_ASSERT(BResponseHeld_A, s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable
                               (s_axi_bresp_o))
  `CAY_ASSERT(RResponseHeld_A, s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable
                               ({s_axi_rresp_o, s_axi_rdata_o}))
  `CAY_ASSERT(WriteFollowsResponse_A, write_fire |=> s_axi_bvalid_o)
  `CAY_ASSERT(ReadFollowsResponse_A, read_fire |=> s_axi_rvalid_o)
  `CAY_ASSERT_KNOWN(AxiOutputsKnown_A, {s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o,
                                        s_axi_arready_o, s_axi_rvalid_o})

  // Check the command FIFO
  `CAY_ASSERT(PopNeedsEntry_A, cmd_ready_i |-> cmd_valid_o)
  `CAY_ASSERT(HeadRefilled_A, !head_valid_q && !queue_empty && !flush_o |=> head_valid_q)
  `CAY_ASSERT_KNOWN(HeadKnown_A, head_valid_q ? head_q : '0)
  `CAY_ASSERT(NoPushWhenFull_A, fifo_push |-> !fifo_full)
  `CAY_ASSERT(QueueFullNeedsPop_A, fifo_push && queue_full |-> queue_pop)
  `CAY_ASSERT(FlushNotWithPush_A, !(flush_o && fifo_push))
  `CAY_ASSERT(HaltFollowsStatus_A, halt_o == |status_q[StatusWidth-2:0])

  // Check the read-back capture
  `CAY_ASSERT_KNOWN(ReadbackReturnKnown_A, rd_valid_i)
  `CAY_ASSERT(ReadbackCaptured_A, rd_valid_i |=> readback_q == $past(rd_data_i))
  `CAY_ASSERT(ReadbackValidSet_A, readback_set_q && !read_pushed |=> readback_valid_q)

  `CAY_COVER(DropWhenFull_C, push_dropped)
  `CAY_COVER(ReadPushMeetsSet_C, read_pushed && readback_set_q)
  `CAY_COVER(SetMeetsClear_C, write_fire && write_status && |(status_set & status_clear))

endmodule
