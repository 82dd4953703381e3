// Proof properties under random stimulus

module cay_formal_sim_tb;
  import cay_acl_pkg::*;

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoWidth = 3;
  localparam int unsigned BufferWidth = 8;
  localparam logic [FifoWidth-1:0] Mark = '1;
  localparam int unsigned ReturnGap = 4;
  localparam int unsigned ReturnBound = 8;
  localparam int unsigned ReportEvery = 1000;
  localparam int unsigned ResetCycles = 1;
  localparam int unsigned WindowPhase = 500;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycles = 5000;
  int unsigned cycle = 0;

  always #5 clk = !clk;

  // Draw true with probability 1/n
  function automatic logic one_in(int unsigned n);
    return ($urandom % n) == 0;
  endfunction

  // FIFO stimulus
  logic                 fifo_flush;
  logic                 fifo_push;
  logic [FifoWidth-1:0] fifo_data;
  logic                 fifo_pop;
  logic                 fifo_track;

  cay_fifo_props #(
      .Depth(FifoDepth),
      .Width(FifoWidth)
  ) u_fifo_props (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .flush_i(fifo_flush),
      .push_i (fifo_push),
      .data_i (fifo_data),
      .pop_i  (fifo_pop),
      .track_i(fifo_track),
      .mark_i (Mark)
  );

  // Front end stimulus
  logic                                 key_valid;
  cay_key_t                             key;
  logic                                 frontend_enable;
  logic                                 frontend_epoch;
  logic                                 slot_req;
  logic                                 credit_return;
  logic                                 frontend_slot_load;
  cay_slot_ctl_t                        frontend_slot_ctl;
  logic          [FrontEndSlotBits-1:0] frontend_slot_data;

  cay_frontend_props #(
      .ReturnGap(ReturnGap)
  ) u_frontend_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .key_valid_i    (key_valid),
      .key_i          (key),
      .enable_i       (frontend_enable),
      .epoch_i        (frontend_epoch),
      .slot_req_i     (slot_req),
      .credit_return_i(credit_return),
      .slot_load_i    (frontend_slot_load),
      .slot_ctl_i     (frontend_slot_ctl),
      .slot_data_i    (frontend_slot_data),
      .retire_i       (1'b0)
  );

  // Engine stimulus
  logic           cmd_valid;
  cay_cmd_entry_t cmd;
  logic           engine_halt;
  logic           engine_flush;
  logic           engine_accept;
  logic           result_fire;
  logic           result_epoch;
  logic           rd_valid;

  cay_engine_props #(
      .ReturnBound(ReturnBound)
  ) u_engine_props (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .halt_i        (engine_halt),
      .flush_i       (engine_flush),
      .accept_i      (engine_accept),
      .result_fire_i (result_fire),
      .result_epoch_i(result_epoch),
      .rd_valid_i    (rd_valid)
  );

  // Channel buffer stimulus
  logic                   buffer_enable;
  logic                   buffer_valid;
  logic [BufferWidth-1:0] buffer_data;
  logic                   buffer_ready;

  cay_axi_buffer_props #(
      .Width(BufferWidth)
  ) u_buffer_props (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .enable_i(buffer_enable),
      .valid_i (buffer_valid),
      .data_i  (buffer_data),
      .ready_i (buffer_ready)
  );

  // Register window stimulus
  logic        awvalid;
  logic [11:0] awaddr;
  logic        wvalid;
  logic [31:0] wdata;
  logic        bready;
  logic        arvalid;
  logic [11:0] araddr;
  logic        rready;
  logic        window_cmd_ready;
  logic        init_done;
  logic        err_invalid;
  logic        err_range;
  logic        err_discarded;
  logic        epoch_fault;
  logic        window_rd_valid;
  logic [31:0] window_rd_data;

  cay_window_props u_window_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awprot_i (3'b000),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (4'hF),
      .s_axi_bready_i (bready),
      .s_axi_arvalid_i(arvalid),
      .s_axi_araddr_i (araddr),
      .s_axi_arprot_i (3'b000),
      .s_axi_rready_i (rready),
      .cmd_ready_i    (window_cmd_ready),
      .epoch_i        (1'b0),
      .engine_busy_i  (1'b0),
      .drain_pending_i(1'b0),
      .init_done_i    (init_done),
      .err_invalid_i  (err_invalid),
      .err_range_i    (err_range),
      .err_discarded_i(err_discarded),
      .epoch_fault_i  (epoch_fault),
      .lookup_i       (1'b0),
      .lookup_banks_i ('0),
      .rd_valid_i     (window_rd_valid),
      .rd_data_i      (ReadBits'(window_rd_data))
  );

  // Note a command taken at the last edge
  logic head_taken;

  always_ff @(posedge clk) begin
    head_taken <= cmd_valid && u_engine_props.cmd_ready;
  end

  // Note the AXI requests taken at the last edge
  logic address_taken;
  logic value_taken;
  logic read_taken;

  always_ff @(posedge clk) begin
    address_taken <= awvalid && u_window_props.awready;
    value_taken   <= wvalid && u_window_props.wready;
    read_taken    <= arvalid && u_window_props.arready;
  end

  // Count the events that make the properties bite
  int unsigned mark_pops = 0;
  int unsigned flushes = 0;
  int unsigned credits_exhausted = 0;
  int unsigned slots = 0;
  int unsigned flips = 0;
  int unsigned retires = 0;
  int unsigned long_flip_waits = 0;
  int unsigned set_meets_clear = 0;
  int unsigned irqs = 0;
  int unsigned writes_split = 0;
  int unsigned writes_held = 0;
  int unsigned reads_held = 0;
  int unsigned buffer_full = 0;
  int unsigned buffer_stalls = 0;
  int unsigned readback_sets = 0;
  int unsigned captures_not_last = 0;
  int unsigned last_reads_lost = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      mark_pops <= mark_pops + 32'(u_fifo_props.mark_pop);
      flushes <= flushes + 32'(fifo_flush && !u_fifo_props.empty);
      credits_exhausted <= credits_exhausted
                         + 32'(u_frontend_props.outstanding == ResultQueueDepth);
      slots <= slots + 32'(u_engine_props.slot_req);
      flips <= flips + 32'(u_engine_props.flip_taken);
      retires <= retires + 32'(u_engine_props.retire);
      long_flip_waits <= long_flip_waits + 32'(u_engine_props.flip_wait == SlotHoldCycles);
      set_meets_clear <= set_meets_clear + 32'(u_window_props.set_meets_clear != '0);
      irqs <= irqs + 32'(u_window_props.irq);
      writes_split <= writes_split + 32'(u_window_props.aw_fire != u_window_props.w_fire);
      writes_held <= writes_held + 32'(u_window_props.write_held);
      reads_held <= reads_held + 32'(u_window_props.read_held);
      buffer_full <= buffer_full + 32'(u_buffer_props.count_q == 2'd2);
      buffer_stalls <= buffer_stalls + 32'(u_buffer_props.stalled_q);
      readback_sets <= readback_sets + 32'(u_window_props.last_read_captured
                                          && !u_window_props.read_write);
      captures_not_last <= captures_not_last + 32'(u_window_props.capture_q
                                                  && u_window_props.reads_open);
      last_reads_lost <= last_reads_lost + 32'(u_window_props.last_read_lost);
    end
  end

  // Drive the FIFO
  task automatic drive_fifo();
    logic full;
    logic empty;
    full = u_fifo_props.full;
    empty = u_fifo_props.empty;
    fifo_flush = one_in(40);
    fifo_pop = !empty && one_in(2);
    fifo_push = one_in(2) && (!full || fifo_pop);
    fifo_track = fifo_push && !fifo_flush && !u_fifo_props.tracking_q && one_in(3);
    fifo_data = fifo_track ? Mark : FifoWidth'($urandom % (2 ** FifoWidth - 1));
  endtask

  // Drive the front end, returning credits slower than keys arrive
  task automatic drive_frontend();
    logic must_return;
    logic outstanding;
    outstanding = (u_frontend_props.outstanding != '0);
    must_return = outstanding && (32'(u_frontend_props.gap) >= ReturnGap);
    key_valid = !one_in(8);
    key = cay_key_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    frontend_enable = !one_in(50);
    if (one_in(200)) frontend_epoch = !frontend_epoch;
    slot_req = !slot_req && one_in(30);
    credit_return = must_return || (outstanding && one_in(3));
  endtask

  // Drive the engine with mostly valid commands and an in-order result stream
  task automatic drive_engine();
    cay_cmd_reg_t command;
    logic [1:0][$bits(u_engine_props.in_flight_total)-1:0] in_flight;
    logic must_fire;
    logic epoch;
    epoch = u_engine_props.epoch;
    in_flight = u_engine_props.in_flight;
    must_fire = u_engine_props.accept_history_q[ReturnBound-1]
             && (u_engine_props.in_flight_total == u_engine_props.recent_accepts);
    engine_accept = one_in(2);
    result_fire = must_fire || ((u_engine_props.in_flight_total != '0) && one_in(2));
    result_epoch = (in_flight[!epoch] != '0) ? !epoch : epoch;

    // Hold the head entry until it is taken, as the command FIFO does
    if (!cmd_valid || head_taken) begin
      command = '0;
      command.table_id = 5'(TableAction);
      command.index = 16'($urandom % RuleCount);
      case ($urandom % 8)
        0, 1, 2: command.opcode = OpWrite;
        3: command.opcode = OpRead;
        4, 5: command.opcode = OpFlip;
        6: command.opcode = 3'($urandom);
        default: begin
          command.opcode = OpWrite;
          command.index  = 16'($urandom);
        end
      endcase
      cmd_valid = one_in(2);
      cmd.kind = one_in(3) ? EntryData : EntryCommand;
      cmd.word = 6'($urandom % StagingWords);
      cmd.payload = (cmd.kind == EntryData) ? $urandom : 32'(command);
    end
    engine_halt = one_in(200);
    engine_flush = one_in(200);
    rd_valid = u_engine_props.u_engine.read_pending_q && one_in(4);
  endtask

  // Drive the channel buffer without holding requests, which the buffer does not need
  task automatic drive_buffer();
    buffer_enable = !one_in(20);
    buffer_valid  = one_in(2);
    buffer_data   = BufferWidth'($urandom);
    buffer_ready  = one_in(2);
  endtask

  // Drive the register window, holding each request until it is taken and AW and W apart. Every
  // other phase keeps command errors rare, so that READs start and return their data.
  task automatic drive_window();
    logic [11:0] addresses[6] = '{12'h010, 12'h010, 12'h014, 12'h01C, 12'h100, 12'h00C};
    logic calm;
    int unsigned error_odds;
    calm = ((cycle / WindowPhase) % 2) == 1;
    error_odds = calm ? 80 : 6;
    if (!awvalid || address_taken) begin
      awvalid = one_in(2);
      awaddr  = addresses[$urandom%6];
    end
    if (!wvalid || value_taken) begin
      wvalid = one_in(2);
      wdata  = $urandom;
      if (one_in(3)) wdata[OpcodeWidth-1:0] = OpRead;
    end
    if (!arvalid || read_taken) begin
      arvalid = one_in(2);
      araddr  = addresses[$urandom%6];
    end
    bready = !one_in(3);
    rready = !one_in(3);
    window_cmd_ready = u_window_props.cmd_valid && one_in(2);
    err_invalid = one_in(error_odds);
    err_range = one_in(error_odds);
    err_discarded = one_in(error_odds);
    epoch_fault = one_in(6);

    // Reject a READ taken under halt, and return data only for a READ started
    if (u_window_props.halted_read_q && !(err_invalid || err_range)) err_discarded = 1'b1;
    window_rd_valid = (u_window_props.reads_started_q != '0) && one_in(4);
    window_rd_data  = $urandom;
  endtask

  // Hold every input quiet
  task automatic drive_idle();
    {fifo_flush, fifo_push, fifo_pop, fifo_track, fifo_data} = '0;
    {key_valid, credit_return, slot_req} = '0;
    key = '0;
    frontend_enable = 1'b0;
    frontend_slot_load = 1'b0;
    frontend_slot_ctl = '0;
    frontend_slot_data = '0;
    {cmd_valid, engine_halt, engine_flush, engine_accept, result_fire, result_epoch, rd_valid} = '0;
    cmd = '0;
    {awvalid, wvalid, bready, arvalid, rready, window_cmd_ready} = '0;
    {awaddr, araddr, wdata} = '0;
    {err_invalid, err_range, err_discarded, epoch_fault} = '0;
    window_rd_valid = 1'b0;
    window_rd_data = '0;
    {buffer_enable, buffer_valid, buffer_ready} = '0;
    buffer_data = '0;
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    $display("formal_sim: %0d cycles of random stimulus on five property wrappers", cycles);
    drive_idle();
    frontend_epoch = 1'b0;
    init_done = 1'b0;

    // Give reset an edge, so that the asynchronous reset acts before the first clock
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Pulse reset now and then, in mid-traffic
      if (one_in(1500)) begin
        $display("formal_sim: reset at cycle %0d", cycle);
        rst_n = 1'b0;
        init_done = 1'b0;
        drive_idle();
        repeat (ResetCycles) @(negedge clk);
        rst_n = 1'b1;
        continue;
      end

      // Finish init a few cycles after reset
      if (!init_done && one_in(4)) init_done = 1'b1;

      drive_fifo();
      drive_frontend();
      drive_engine();
      drive_window();
      drive_buffer();
      if ((cycle + 1) % ReportEvery == 0) begin
        $display("formal_sim: cycle %0d, %0d marked pops, %0d flips, %0d retires", cycle + 1,
                 mark_pops, flips, retires);
      end
    end

    @(negedge clk);
    $display("formal_sim: marked pops %0d, flushes %0d, credits exhausted %0d, slots %0d",
             mark_pops, flushes, credits_exhausted, slots);
    $display("formal_sim: flips %0d, retires %0d, flips held behind a slot %0d", flips, retires,
             long_flip_waits);
    $display("formal_sim: set meets clear %0d, irq cycles %0d", set_meets_clear, irqs);
    $display("formal_sim: AW and W taken apart %0d, writes held %0d, reads held %0d", writes_split,
             writes_held, reads_held);
    $display("formal_sim: channel buffer full %0d, entries stalled %0d", buffer_full,
             buffer_stalls);
    $display("formal_sim: read-back valid set %0d, captures not last %0d, last READs lost %0d",
             readback_sets, captures_not_last, last_reads_lost);
    if ((mark_pops == 0) || (flushes == 0) || (credits_exhausted == 0) || (slots == 0)
        || (flips == 0) || (retires == 0) || (long_flip_waits == 0) || (set_meets_clear == 0)
        || (irqs == 0) || (writes_split == 0) || (writes_held == 0) || (reads_held == 0)
        || (buffer_full == 0) || (buffer_stalls == 0) || (readback_sets == 0)
        || (captures_not_last == 0) || (last_reads_lost == 0)) begin
      $display("TEST FAILED: a property was never exercised");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
