// Route proof properties under random stimulus

module cay_route_formal_sim_tb;
  import cay_route_pkg::*;

  localparam int unsigned DoneBound = 4;
  localparam int unsigned PopBound = DoneBound + 2;
  localparam int unsigned CheckedWord = 5;
  localparam int unsigned PhaseCycles = 700;
  localparam int unsigned ReportEvery = 4000;
  // Pulse reset for one cycle, the shortest reset that clears words in flight
  localparam int unsigned ResetCycles = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycles = 20000;
  int unsigned cycle = 0;

  always #5 clk = !clk;

  // Draw true with probability 1/n
  function automatic logic one_in(int unsigned n);
    return ($urandom % n) == 0;
  endfunction

  // Fill the window's command FIFO in every third phase, and starve the front end of credits in
  // another
  logic filling;
  logic starving;

  assign filling  = ((cycle / PhaseCycles) % 3) == 1;
  assign starving = ((cycle / PhaseCycles) % 3) == 2;

  // Register window stimulus
  logic                                     awvalid;
  logic                  [AxiAddrWidth-1:0] awaddr;
  logic                                     wvalid;
  logic                  [AxiDataWidth-1:0] wdata;
  logic                                     bready;
  logic                                     arvalid;
  logic                  [AxiAddrWidth-1:0] araddr;
  logic                                     rready;
  logic                                     window_pop;
  cay_route_cmd_errors_t                    window_errors;
  logic                                     window_init;
  logic                                     readback_done;
  logic                                     parity_error;
  cay_route_where_t                         parity_where;

  cay_route_window_props u_window_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awprot_i ('0),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  ('1),
      .s_axi_bready_i (bready),
      .s_axi_arvalid_i(arvalid),
      .s_axi_araddr_i (araddr),
      .s_axi_arprot_i ('0),
      .s_axi_rready_i (rready),
      .cmd_pop_i      (window_pop),
      .errors_i       (window_errors),
      .engine_busy_i  (1'b0),
      .init_done_i    (window_init),
      .readback_done_i(readback_done),
      .readback_data_i($urandom),
      .lookups_i      ('0),
      .parity_count_i ('0),
      .parity_error_i (parity_error),
      .parity_where_i (parity_where)
  );

  // Engine stimulus
  logic                                              cmd_valid;
  cay_route_fifo_entry_t                             cmd;
  logic                                              engine_halt;
  logic                                              engine_flush;
  logic                                              slot_done;
  logic                  [StagingWordIndexWidth-1:0] readback_word;

  cay_route_engine_props #(
      .DoneBound  (DoneBound),
      .CheckedWord(CheckedWord)
  ) u_engine_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .halt_i         (engine_halt),
      .flush_i        (engine_flush),
      .slot_done_i    (slot_done),
      .readback_word_i(readback_word)
  );

  // Front end stimulus
  logic                                key_valid;
  cay_route_key_t                      key;
  logic                                frontend_init;
  logic                                credit;
  logic                                slot_req;
  logic                                slot_load;
  cay_route_slot_t                     slot;
  cay_route_vrf_entry_t                slot_data;
  logic                                vrf_clear;
  logic                 [VrfWidth-1:0] vrf_clear_index;

  cay_route_frontend_props u_frontend_props (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .key_valid_i      (key_valid),
      .key_i            (key),
      .init_done_i      (frontend_init),
      .credit_i         (credit),
      .slot_req_i       (slot_req),
      .slot_load_i      (slot_load),
      .slot_i           (slot),
      .slot_data_i      (slot_data),
      .vrf_clear_i      (vrf_clear),
      .vrf_clear_index_i(vrf_clear_index)
  );

  // Note the AXI requests and the engine head taken at the last edge
  logic address_taken;
  logic value_taken;
  logic read_taken;
  logic head_taken;
  logic head_flushed;

  always_ff @(posedge clk) begin
    address_taken <= awvalid && u_window_props.awready;
    value_taken   <= wvalid && u_window_props.wready;
    read_taken    <= arvalid && u_window_props.arready;
    head_taken    <= cmd_valid && u_engine_props.cmd_pop;
    head_flushed  <= engine_flush;
  end

  // Count the events that make the properties bite
  int unsigned mark_pops = 0;
  int unsigned flushes = 0;
  int unsigned drops = 0;
  int unsigned set_meets_clear = 0;
  int unsigned parity_meets_clear = 0;
  int unsigned writes_held = 0;
  int unsigned reads_held = 0;
  int unsigned loads = 0;
  int unsigned form_failures = 0;
  int unsigned discards = 0;
  int unsigned flush_drops = 0;
  int unsigned checked_stages = 0;
  int unsigned long_head_waits = 0;
  int unsigned credits_exhausted = 0;
  int unsigned markers = 0;
  int unsigned vrf_dones = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      mark_pops <= mark_pops + 32'(u_window_props.mark_pop);
      flushes <= flushes + 32'(u_window_props.flush && (u_window_props.fifo_count_q != '0));
      drops <= drops + 32'(u_window_props.dropped);
      set_meets_clear <= set_meets_clear + 32'(u_window_props.set_meets_clear != '0);
      parity_meets_clear <= parity_meets_clear
                          + 32'(u_window_props.set_meets_clear[StatusParityBit]);
      writes_held <= writes_held + 32'(u_window_props.write_held);
      reads_held <= reads_held + 32'(u_window_props.read_held);
      loads <= loads + 32'(u_engine_props.load);
      form_failures <= form_failures + 32'(u_engine_props.form_fails_now);
      discards <= discards + 32'(u_engine_props.discard_due);
      flush_drops <= flush_drops + 32'(u_engine_props.start_due && engine_flush);
      checked_stages <= checked_stages + 32'(u_engine_props.stage_due
                                             && (32'(u_engine_props.entry_q.word) == CheckedWord));
      long_head_waits <= long_head_waits + 32'(u_engine_props.head_wait == PopBound);
      credits_exhausted <= credits_exhausted
                         + 32'(u_frontend_props.outstanding == ResultQueueDepth);
      markers <= markers + 32'(u_frontend_props.walk.slot);
      vrf_dones <= vrf_dones + 32'(u_frontend_props.slot_done);
    end
  end

  // Drive the register window, holding each request until it is taken, and keep at most one
  // marked value (bit 0 set) between its W handshake and its pop from the FIFO
  task automatic drive_window();
    logic [AxiAddrWidth-1:0] addresses[12] = '{
        12'h00C,
        12'h00C,
        12'h010,
        12'h018,
        12'h018,
        12'h204,
        12'h3FC,
        12'h008,
        12'h024,
        12'h404,
        12'h801,
        12'h900
    };
    logic [AxiAddrWidth-1:0] pushes[3] = '{12'h018, 12'h200, 12'h314};
    logic mark_busy;
    mark_busy = u_window_props.tracking_q;
    for (int i = 0; i < 2; i++) begin
      if ((32'(u_window_props.count_q[1]) > i) && u_window_props.queue_q[1][i][0]) begin
        mark_busy = 1'b1;
      end
    end
    if (!awvalid || address_taken) begin
      awvalid = one_in(2);
      awaddr  = filling ? pushes[$urandom%3] : addresses[$urandom%12];
    end
    if (!wvalid || value_taken) begin
      wvalid = one_in(2);
      wdata = $urandom;
      wdata[0] = !mark_busy && one_in(4);
    end
    if (!arvalid || read_taken) begin
      arvalid = one_in(2);
      araddr  = addresses[$urandom%12];
    end
    bready = !one_in(3);
    rready = !one_in(3);
    window_pop = u_window_props.cmd_valid && !u_window_props.flush &&
        (filling ? one_in(40) : one_in(2));
    window_errors = '0;
    if (!filling) begin
      window_errors = cay_route_cmd_errors_t'({one_in(12), one_in(12), one_in(12), one_in(12)});
    end
    readback_done = one_in(8);
    parity_error  = one_in(5);
    parity_where  = cay_route_where_t'($urandom);
  endtask

  // Drive the engine with a head that stays until it is popped or flushed, as the FIFO keeps it
  task automatic drive_engine();
    cay_route_cmd_t command;
    logic requested;
    if (!engine_halt && one_in(150)) begin
      engine_halt = 1'b1;
    end else if (engine_halt && one_in(6)) begin
      engine_halt = 1'b0;
    end
    engine_flush = engine_halt && one_in(4);
    if (!cmd_valid || head_taken || head_flushed) begin
      command = '0;
      command.opcode = OpcodeWidth'(1 + ($urandom % 4));
      if (one_in(10)) command.opcode = OpcodeWidth'($urandom);
      command.valid = one_in(2);
      command.level = LevelCodeWidth'($urandom);
      command.vrf   = VrfWidth'($urandom);
      command.index = BucketIndexWidth'($urandom % level_buckets(command.level));
      if (one_in(10)) command.index = BucketIndexWidth'($urandom);
      cmd_valid = u_engine_props.init_done && one_in(2);
      cmd.is_data = one_in(2);
      cmd.word = one_in(3) ? StagingWordIndexWidth'(CheckedWord) : StagingWordIndexWidth'($urandom);
      cmd.value = cmd.is_data ? (one_in(2) ? '0 : $urandom) : RegWidth'(command);
    end
    requested = u_engine_props.requested_q;
    slot_done = requested && ((32'(u_engine_props.done_wait) >= DoneBound - 1) || one_in(2));
    readback_word = StagingWordIndexWidth'($urandom);
  endtask

  // Clear the VRF table after reset, then raise init done in the next cycle
  int unsigned clear_count = 0;
  int unsigned other_busy = 0;
  int unsigned slot_gap = 0;

  task automatic drive_frontend();
    logic outstanding;
    vrf_clear = 1'b0;
    if (!frontend_init) begin
      if (clear_count == VrfCount) begin
        frontend_init = 1'b1;
      end else begin
        vrf_clear = 1'b1;
        vrf_clear_index = VrfWidth'(clear_count);
        clear_count++;
      end
    end

    key_valid = !one_in(6);
    key = cay_route_key_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    outstanding = (u_frontend_props.outstanding != '0);
    credit = outstanding && (starving ? one_in(4) : !one_in(3));

    // Follow the engine: a load, then its request, then nothing until its done, and requests of
    // other tables that keep the slot for a few cycles
    slot_load = 1'b0;
    slot_req = 1'b0;
    if (u_frontend_props.vrf_load_q) begin
      slot_req = 1'b1;
    end else if (other_busy != 0) begin
      other_busy--;
    end else if (!u_frontend_props.vrf_busy_q && frontend_init) begin
      if (slot_gap != 0) begin
        slot_gap--;
      end else if (one_in(20)) begin
        slot_load = 1'b1;
        slot.op = one_in(2) ? SlotWrite : SlotRead;
        slot.index = BucketIndexWidth'($urandom % VrfCount);
        slot_data = cay_route_vrf_entry_t'($urandom);
        slot_gap = 2;
      end else if (one_in(20)) begin
        slot_req   = 1'b1;
        other_busy = 6 + ($urandom % 10);
        slot_gap   = 2;
      end
    end
  endtask

  // Hold every input quiet
  task automatic drive_idle();
    {awvalid, wvalid, bready, arvalid, rready, window_pop} = '0;
    {awaddr, araddr, wdata} = '0;
    window_errors = '0;
    {readback_done, parity_error} = '0;
    parity_where = '0;
    {cmd_valid, engine_halt, engine_flush, slot_done} = '0;
    cmd = '0;
    readback_word = '0;
    {key_valid, credit, slot_req, slot_load, vrf_clear} = '0;
    key = '0;
    slot = '0;
    slot_data = '0;
    vrf_clear_index = '0;
    clear_count = 0;
    other_busy = 0;
    slot_gap = 0;
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    $display("route_formal_sim: %0d cycles of random stimulus on three property wrappers", cycles);
    drive_idle();
    window_init   = 1'b0;
    frontend_init = 1'b0;

    // Give reset an edge, so that the asynchronous reset acts before the first clock
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Pulse reset now and then, in mid-traffic
      if (one_in(4000)) begin
        $display("route_formal_sim: reset at cycle %0d", cycle);
        rst_n = 1'b0;
        window_init = 1'b0;
        frontend_init = 1'b0;
        drive_idle();
        repeat (ResetCycles) @(negedge clk);
        rst_n = 1'b1;
        continue;
      end

      // Finish the window's init a few cycles after reset
      if (!window_init && one_in(4)) window_init = 1'b1;

      drive_window();
      drive_engine();
      drive_frontend();
      if ((cycle + 1) % ReportEvery == 0) begin
        $display("route_formal_sim: cycle %0d, %0d marked pops, %0d loads, %0d markers", cycle + 1,
                 mark_pops, loads, markers);
      end
    end

    @(negedge clk);
    $display("route_formal_sim: marked pops %0d, flushes %0d, drops %0d", mark_pops, flushes,
             drops);
    $display("route_formal_sim: set meets clear %0d, parity meets clear %0d", set_meets_clear,
             parity_meets_clear);
    $display("route_formal_sim: writes held %0d, reads held %0d", writes_held, reads_held);
    $display("route_formal_sim: loads %0d, form failures %0d, discards %0d, flush drops %0d",
             loads, form_failures, discards, flush_drops);
    $display("route_formal_sim: checked word staged %0d, heads waiting %0d cycles %0d",
             checked_stages, PopBound, long_head_waits);
    $display("route_formal_sim: credits exhausted %0d, markers %0d, VRF slots done %0d",
             credits_exhausted, markers, vrf_dones);
    if ((mark_pops == 0) || (flushes == 0) || (drops == 0) || (set_meets_clear == 0)
        || (parity_meets_clear == 0) || (writes_held == 0) || (reads_held == 0) || (loads == 0)
        || (form_failures == 0) || (discards == 0) || (flush_drops == 0) || (checked_stages == 0)
        || (long_head_waits == 0) || (credits_exhausted == 0) || (markers == 0)
        || (vrf_dones == 0)) begin
      $display("TEST FAILED: a property was never exercised");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
