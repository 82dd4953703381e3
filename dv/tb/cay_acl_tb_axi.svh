// AXI4-Lite master and command streamer

  // Write requests waiting for the channel
  cay_axi_write_t write_queue[$];
  int unsigned write_next_id = 0;
  int unsigned write_sent = 0;
  int unsigned write_done = 0;
  logic [1:0] write_resp[int unsigned];
  longint unsigned write_taken_cycle[int unsigned];
  int unsigned write_slverr_count = 0;
  int unsigned write_lost_count = 0;
  bit read_busy = 1'b0;
  longint unsigned read_taken_cycle = 0;

  // Hooks set by tests
  bit arm_slot_on_cmd = 1'b0;
  bit slot_armed = 1'b0;
  longint unsigned last_cmd_cycle = 0;

  function automatic logic [31:0] raw_cmd_word(int unsigned opcode, int unsigned table_code,
                                               int unsigned index, bit clear = 1'b0);
    return {index[15:0], 7'd0, table_code[4:0], clear, opcode[2:0]};
  endfunction

  // Agent knobs, all off by default
  int unsigned axi_skew_percent = 0;
  int unsigned axi_gap_max = 4;
  int unsigned axi_bready_low_percent = 0;
  int unsigned axi_rready_low_percent = 0;
  int unsigned axi_stall_max = 8;

  // Agent figures
  longint unsigned axi_writes_aw_first = 0;
  longint unsigned axi_writes_w_first = 0;
  longint unsigned axi_writes_delayed = 0;
  longint unsigned axi_b_held_cycles = 0;
  longint unsigned axi_r_held_cycles = 0;
  longint unsigned axi_b_held_max = 0;
  longint unsigned axi_r_held_max = 0;
  longint unsigned axi_w_blocked_by_b = 0;

  initial begin
    void'($value$plusargs("AXI_SKEW=%d", axi_skew_percent));
    void'($value$plusargs("AXI_GAP_MAX=%d", axi_gap_max));
    void'($value$plusargs("AXI_BREADY_LOW=%d", axi_bready_low_percent));
    void'($value$plusargs("AXI_RREADY_LOW=%d", axi_rready_low_percent));
    void'($value$plusargs("AXI_STALL_MAX=%d", axi_stall_max));
    if (axi_gap_max == 0) axi_gap_max = 1;
    if (axi_stall_max == 0) axi_stall_max = 1;
  end

  // Write channel state
  bit write_active = 1'b0;
  bit aw_done = 1'b0;
  bit w_done = 1'b0;
  int unsigned aw_wait = 0;
  int unsigned w_wait = 0;
  cay_axi_write_t write_current;
  logic [11:0] taken_addr;
  logic [31:0] taken_data;

  // Pick when AW and W of the next write are raised
  function automatic void plan_write_skew();
    aw_wait = 0;
    w_wait  = 0;
    if (axi_skew_percent == 0 || $urandom_range(99) >= axi_skew_percent) return;
    case ($urandom_range(2))
      0: begin
        w_wait = $urandom_range(1, axi_gap_max);
        axi_writes_aw_first++;
      end
      1: begin
        aw_wait = $urandom_range(1, axi_gap_max);
        axi_writes_w_first++;
      end
      default: begin
        aw_wait = $urandom_range(axi_gap_max);
        w_wait  = aw_wait;
        axi_writes_delayed++;
      end
    endcase
  endfunction

  // Drive AW and W, each held until its handshake, one write at a time
  always @(posedge clk or negedge rst_n) begin : write_driver
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      write_queue.delete();
      write_active = 1'b0;
      aw_done = 1'b0;
      w_done = 1'b0;
      write_lost_count += write_next_id - write_done;
      write_sent = write_next_id;
      write_done = write_next_id;
    end else begin
      automatic bit aw_left = awvalid && !awready;
      automatic bit w_left = wvalid && !wready;

      // Record the handshakes at this edge, a write being taken once both are done
      if (awvalid && awready) begin
        aw_done = 1'b1;
        taken_addr = awaddr;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        taken_data = wdata;
      end
      if (aw_done && w_done) begin
        write_taken_cycle[write_sent] = cycle;
        if (taken_addr == RegCmd) begin
          last_cmd_cycle = cycle;
          if (arm_slot_on_cmd) slot_armed = 1'b1;
          if (taken_data[2:0] == 3'(OpFlip)) sb_flip_pushed();
        end
        write_sent++;
        write_active = 1'b0;
        aw_done = 1'b0;
        w_done = 1'b0;
      end

      // Take the next request
      if (!write_active && !aw_left && !w_left && !aw_done && !w_done
          && write_queue.size() > 0) begin
        write_current = write_queue.pop_front();
        write_active = 1'b1;
        plan_write_skew();
      end

      // Present each channel once its wait has run out
      if (aw_left) awvalid <= 1'b1;
      else if (write_active && !aw_done && aw_wait == 0) begin
        awvalid <= 1'b1;
        awaddr  <= write_current.addr;
      end else begin
        awvalid <= 1'b0;
        if (write_active && !aw_done) aw_wait--;
      end
      if (w_left) wvalid <= 1'b1;
      else if (write_active && !w_done && w_wait == 0) begin
        wvalid <= 1'b1;
        wdata  <= write_current.data;
      end else begin
        wvalid <= 1'b0;
        if (write_active && !w_done) w_wait--;
      end
    end
  end

  // Collect write responses in order
  always @(posedge clk) begin : write_response
    if (rst_n && bvalid && bready) begin
      if (write_done >= write_sent) fail("write response without a write");
      else begin
        write_resp[write_done] = bresp;
        if (bresp != RespOkay) write_slverr_count++;
        write_done++;
      end
    end
  end

  // Drop BREADY and RREADY for random stretches, each followed by a ready cycle
  int unsigned b_low_left = 0;
  int unsigned r_low_left = 0;

  always @(posedge clk) begin : response_ready
    if (b_low_left > 0) begin
      b_low_left--;
      bready <= 1'b0;
    end else if (axi_bready_low_percent > 0 && bready
                 && $urandom_range(99) < axi_bready_low_percent) begin
      b_low_left = $urandom_range(axi_stall_max);
      bready <= 1'b0;
    end else bready <= 1'b1;

    if (r_low_left > 0) begin
      r_low_left--;
      rready <= 1'b0;
    end else if (axi_rready_low_percent > 0 && rready
                 && $urandom_range(99) < axi_rready_low_percent) begin
      r_low_left = $urandom_range(axi_stall_max);
      rready <= 1'b0;
    end else rready <= 1'b1;
  end

  // Hold BREADY or RREADY low from the next edge, overriding the random stretches
  task automatic hold_bready(int unsigned cycles);
    b_low_left = cycles;
  endtask

  task automatic hold_rready(int unsigned cycles);
    r_low_left = cycles;
  endtask

  // Protocol checks on every channel
  bit axi_open = 1'b0;
  bit aw_was_waiting = 1'b0;
  bit w_was_waiting = 1'b0;
  bit ar_was_waiting = 1'b0;
  bit b_was_waiting = 1'b0;
  bit r_was_waiting = 1'b0;
  bit write_taken_last = 1'b0;
  bit read_taken_last = 1'b0;
  logic [11:0] aw_seen;
  logic [31:0] w_seen;
  logic [11:0] ar_seen;
  logic [1:0] b_seen;
  logic [31:0] r_seen;
  logic [1:0] r_resp_seen;
  longint unsigned monitor_writes = 0;
  longint unsigned monitor_b = 0;
  longint unsigned monitor_reads = 0;
  longint unsigned monitor_r = 0;
  longint unsigned b_held_run = 0;
  longint unsigned r_held_run = 0;

  always @(posedge clk) begin : axi_monitor
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid)
        fail($sformatf("AXI ready or valid high in reset (awready %0b wready %0b arready %0b bvalid %0b rvalid %0b)",
                       awready, wready, arready, bvalid, rvalid));
      axi_open = 1'b0;
      aw_was_waiting = 1'b0;
      w_was_waiting = 1'b0;
      ar_was_waiting = 1'b0;
      b_was_waiting = 1'b0;
      r_was_waiting = 1'b0;
      write_taken_last = 1'b0;
      read_taken_last = 1'b0;
      monitor_writes = 0;
      monitor_b = 0;
      monitor_reads = 0;
      monitor_r = 0;
      b_held_run = 0;
      r_held_run = 0;
    end else begin
      automatic bit aw_fire = awvalid && awready;
      automatic bit w_fire = wvalid && wready;
      automatic bit ar_fire = arvalid && arready;
      automatic bit b_fire = bvalid && bready;
      automatic bit r_fire = rvalid && rready;

      // Check the master side: valid held until ready, payload stable
      if (aw_was_waiting && !(awvalid && awaddr == aw_seen))
        fail("agent dropped or changed AW before its handshake");
      if (w_was_waiting && !(wvalid && wdata == w_seen))
        fail("agent dropped or changed W before its handshake");
      if (ar_was_waiting && !(arvalid && araddr == ar_seen))
        fail("agent dropped or changed AR before its handshake");

      // Check the block side: response held until ready, payload stable
      if (b_was_waiting && !(bvalid && bresp == b_seen))
        fail($sformatf("B dropped or changed before BREADY (bvalid %0b bresp %0d, held %0d)", bvalid,
                       bresp, b_seen));
      if (r_was_waiting && !(rvalid && rdata == r_seen && rresp == r_resp_seen))
        fail($sformatf("R dropped or changed before RREADY (rvalid %0b rdata 0x%08h, held 0x%08h)",
                       rvalid, rdata, r_seen));

      // Check that a write is taken on AW and W together and never while B waits
      if (aw_fire != w_fire)
        fail($sformatf("AW and W taken apart (awvalid %0b awready %0b wvalid %0b wready %0b)",
                       awvalid, awready, wvalid, wready));
      if ((aw_fire || w_fire) && bvalid && !bready)
        fail("write taken while its predecessor's response waits for BREADY");
      if (awready || wready || arready) axi_open = 1'b1;
      if (axi_open && awvalid && wvalid && (!bvalid || bready) && !(awready && wready))
        fail("AW and W valid with no response waiting, but the write was not taken");
      if (bvalid && !bready) axi_w_blocked_by_b += awvalid || wvalid;

      // Check one response per request, in order, one cycle after it is taken
      if (write_taken_last && !bvalid) fail("no BVALID in the cycle after a write was taken");
      if (read_taken_last && !rvalid) fail("no RVALID in the cycle after a read was taken");
      if (ar_fire && rvalid && !rready)
        fail("read taken while its predecessor's data waits for RREADY");
      if (b_fire) begin
        if (monitor_b >= monitor_writes) fail("B handshake with no write outstanding");
        monitor_b++;
      end
      if (r_fire) begin
        if (monitor_r >= monitor_reads) fail("R handshake with no read outstanding");
        monitor_r++;
      end
      if (aw_fire && w_fire) monitor_writes++;
      if (ar_fire) monitor_reads++;
      if (monitor_writes > monitor_b + 1) fail("more than one write response outstanding");
      if (monitor_reads > monitor_r + 1) fail("more than one read response outstanding");
      write_taken_last = aw_fire && w_fire;
      read_taken_last = ar_fire;

      // Count the cycles a response is held
      if (bvalid && !bready) begin
        axi_b_held_cycles++;
        b_held_run++;
        if (b_held_run > axi_b_held_max) axi_b_held_max = b_held_run;
      end else b_held_run = 0;
      if (rvalid && !rready) begin
        axi_r_held_cycles++;
        r_held_run++;
        if (r_held_run > axi_r_held_max) axi_r_held_max = r_held_run;
      end else r_held_run = 0;

      // Remember what must stay put
      aw_was_waiting = awvalid && !awready;
      w_was_waiting = wvalid && !wready;
      ar_was_waiting = arvalid && !arready;
      b_was_waiting = bvalid && !bready;
      r_was_waiting = rvalid && !rready;
      aw_seen = awaddr;
      w_seen = wdata;
      ar_seen = araddr;
      b_seen = bresp;
      r_seen = rdata;
      r_resp_seen = rresp;
    end
  end

  // Queue one write and return its id
  function automatic int unsigned axi_push(logic [11:0] addr, logic [31:0] data);
    cay_axi_write_t request;
    request.addr = addr;
    request.data = data;
    write_queue.push_back(request);
    return write_next_id++;
  endfunction

  task automatic wait_write(int unsigned id, output logic [1:0] resp);
    int unsigned start_reset = reset_count;
    while (write_done <= id && reset_count == start_reset) @(posedge clk);
    if (write_resp.exists(id)) resp = write_resp[id];
    else resp = 2'bxx;
  endtask

  task automatic wait_writes_idle();
    int unsigned start_reset = reset_count;
    while (write_done != write_next_id && reset_count == start_reset) @(posedge clk);
  endtask

  task automatic axi_write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp);
    int unsigned id = axi_push(addr, data);
    wait_write(id, resp);
  endtask

  task automatic axi_read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned start_reset = reset_count;
    while (read_busy) @(posedge clk);
    read_busy = 1'b1;
    arvalid <= 1'b1;
    araddr  <= addr;

    // Wait for the address handshake
    do @(posedge clk); while (!(rst_n && arready) && reset_count == start_reset);
    read_taken_cycle = cycle;
    arvalid <= 1'b0;

    // Wait for the read data
    if (reset_count == start_reset) begin
      do @(posedge clk); while (!(rst_n && rvalid && rready) && reset_count == start_reset);
    end
    if (reset_count == start_reset) begin
      data = rdata;
      resp = rresp;
    end else begin
      data = 'x;
      resp = 2'bxx;
    end
    read_busy = 1'b0;
  endtask

  always @(negedge rst_n) arvalid <= 1'b0;

  // Read a register that must answer OKAY
  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    int unsigned start_reset = reset_count;
    axi_read(addr, data, resp);
    if (reset_count == start_reset)
      check(resp == RespOkay, $sformatf("read 0x%03h answered %0d", addr, resp));
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    logic [1:0] resp;
    int unsigned start_reset = reset_count;
    axi_write(addr, data, resp);
    if (reset_count == start_reset)
      check(resp == RespOkay, $sformatf("write 0x%03h answered %0d", addr, resp));
  endtask

  // Push a queue of CMD and DATA writes without overflowing the FIFO
  task automatic stream(cay_axi_write_t q[$], bit expect_okay = 1'b1);
    int unsigned position = 0;
    int unsigned start_reset = reset_count;
    int unsigned errors_before = write_slverr_count;
    logic [31:0] free;
    while (position < q.size() && reset_count == start_reset) begin
      wait_writes_idle();
      reg_read(RegFifoFree, free);
      if (reset_count != start_reset) break;
      if (free == 0) begin
        wait_cycles(16);
        continue;
      end
      for (int unsigned i = 0; i < free && position < q.size(); i++) begin
        void'(axi_push(q[position].addr, q[position].data));
        position++;
      end
    end
    wait_writes_idle();
    if (expect_okay)
      check(write_slverr_count == errors_before,
            $sformatf("stream of %0d writes got %0d error response(s)", q.size(),
                      write_slverr_count - errors_before));
  endtask

  // Push a queue one write per cycle, ignoring FIFO_FREE
  task automatic stream_blind(cay_axi_write_t q[$]);
    foreach (q[i]) void'(axi_push(q[i].addr, q[i].data));
  endtask

  // Count slot commands in a queue
  function automatic int unsigned count_slots(cay_axi_write_t q[$]);
    int unsigned n = 0;
    foreach (q[i]) begin
      if (q[i].addr == RegCmd && (q[i].data[2:0] == 3'(OpWrite) || q[i].data[2:0] == 3'(OpRead)))
        n++;
    end
    return n;
  endfunction

  // Wait until the engine has nothing left to do
  task automatic wait_engine_idle(int unsigned limit = 400000);
    logic [31:0] engine;
    longint unsigned start = cycle;
    wait_writes_idle();
    forever begin
      reg_read(RegEngine, engine);
      if (!engine[EngineBusy]) break;
      if (cycle - start > limit) begin
        fail($sformatf("engine still busy after %0d cycles (ENGINE 0x%08h)", limit, engine));
        break;
      end
      wait_cycles(16);
    end
  endtask

  // Read a table entry through READBACK
  task automatic table_read(cay_table_e table_id, int unsigned index, int unsigned words,
                            output logic [StagingBits-1:0] value, input bit clear = 1'b0);
    logic [31:0] engine;
    logic [31:0] word;
    longint unsigned start;
    value = '0;
    reg_write(RegCmd, cmd_word(OpRead, table_id, index, clear));
    start = cycle;
    forever begin
      reg_read(RegEngine, engine);
      if (engine[EngineReadback]) break;

      // Stop at a command error, because a discarded READ never sets read-back valid
      if (!engine[EngineBusy]) begin
        logic [31:0] status;
        reg_read(RegStatus, status);
        if ((status & 32'(CommandErrorMask)) != 0) return;
      end
      if (cycle - start > 200000) begin
        fail($sformatf("read-back valid never set for table %0d index %0d", table_id, index));
        return;
      end
      wait_cycles(4);
    end
    for (int unsigned k = 0; k < words; k++) begin
      reg_read(RegReadbackBase + 12'(4 * k), word);
      value[32*k+:32] = word;
    end
  endtask

  // Write one table image with its DATA words and CMD
  task automatic table_write(cay_table_e table_id, int unsigned index,
                             logic [StagingBits-1:0] image, int unsigned bits);
    cay_axi_write_t q[$];
    push_table_write(q, table_id, index, image, bits);
    stream(q);
  endtask

  task automatic read_status(output logic [31:0] status);
    reg_read(RegStatus, status);
  endtask
