// AXI4-Lite master and command streamer

  // One request waiting for its channel
  typedef struct {
    int unsigned     id;
    logic [11:0]     addr;
    logic [31:0]     data;
    longint unsigned start;
    int unsigned     delay;
  } axi_item_t;

  // One write or read in the cycle the window must execute it
  typedef struct {
    longint unsigned cycle;
    bit              write;
    int unsigned     id;
    logic [11:0]     addr;
    logic [31:0]     data;
  } axi_exec_t;

  // Requests waiting for their channel
  axi_item_t aw_items[$];
  axi_item_t w_items[$];
  axi_item_t ar_items[$];

  // Write ids: issued, accepted, answered
  int unsigned write_next_id = 0;
  int unsigned write_sent = 0;
  int unsigned write_done = 0;
  logic [1:0] write_resp[int unsigned];
  longint unsigned write_taken_cycle[int unsigned];
  int unsigned write_slverr_count = 0;
  int unsigned write_lost_count = 0;

  // Read ids: issued, accepted, answered
  int unsigned read_next_id = 0;
  int unsigned read_sent = 0;
  int unsigned read_done = 0;
  logic [31:0] read_data[int unsigned];
  logic [1:0] read_resp[int unsigned];
  longint unsigned read_taken_cycle = 0;
  longint unsigned read_taken_at[int unsigned];
  int unsigned read_lost_count = 0;

  // Per-request cycles, kept only while axi_exact is set
  longint unsigned write_exec_cycle[int unsigned];
  longint unsigned write_b_first[int unsigned];
  longint unsigned read_exec_cycle[int unsigned];
  longint unsigned read_r_first[int unsigned];

  // Execute order for register models, kept while axi_log_on is set
  axi_exec_t axi_exec_log[$];
  bit axi_log_on = 1'b0;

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
  int unsigned axi_ar_gap_percent = 0;
  int unsigned axi_bready_low_percent = 0;
  int unsigned axi_rready_low_percent = 0;
  int unsigned axi_stall_max = 8;
  bit axi_exact = 1'b0;

  // Agent figures
  longint unsigned axi_writes_aw_first = 0;
  longint unsigned axi_writes_w_first = 0;
  longint unsigned axi_writes_delayed = 0;
  longint unsigned axi_b_held_cycles = 0;
  longint unsigned axi_r_held_cycles = 0;
  longint unsigned axi_b_held_max = 0;
  longint unsigned axi_r_held_max = 0;
  longint unsigned axi_w_blocked_by_b = 0;
  longint unsigned axi_aw_ahead_max = 0;
  longint unsigned axi_w_ahead_max = 0;
  longint unsigned axi_exact_checks = 0;

  initial begin
    void'($value$plusargs("AXI_SKEW=%d", axi_skew_percent));
    void'($value$plusargs("AXI_GAP_MAX=%d", axi_gap_max));
    void'($value$plusargs("AXI_AR_GAP=%d", axi_ar_gap_percent));
    void'($value$plusargs("AXI_BREADY_LOW=%d", axi_bready_low_percent));
    void'($value$plusargs("AXI_RREADY_LOW=%d", axi_rready_low_percent));
    void'($value$plusargs("AXI_STALL_MAX=%d", axi_stall_max));
    if ($test$plusargs("AXI_EXACT")) axi_exact = 1'b1;
    if (axi_gap_max == 0) axi_gap_max = 1;
    if (axi_stall_max == 0) axi_stall_max = 1;
  end

  // Pick how long AW and W of the next write wait at the head of their channel
  function automatic void plan_write_skew(output int unsigned aw_wait, output int unsigned w_wait);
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

  // Queue a write on AW and W, each offered from its own start cycle
  function automatic int unsigned axi_push_timed(logic [11:0] addr, logic [31:0] data,
                                                 longint unsigned aw_start,
                                                 longint unsigned w_start,
                                                 int unsigned aw_wait = 0,
                                                 int unsigned w_wait = 0);
    axi_item_t item;
    item.id = write_next_id++;
    item.addr = addr;
    item.data = data;
    item.start = aw_start;
    item.delay = aw_wait;
    aw_items.push_back(item);
    item.start = w_start;
    item.delay = w_wait;
    w_items.push_back(item);
    return item.id;
  endfunction

  // Queue one write and return its id
  function automatic int unsigned axi_push(logic [11:0] addr, logic [31:0] data);
    int unsigned aw_wait;
    int unsigned w_wait;
    plan_write_skew(aw_wait, w_wait);
    return axi_push_timed(addr, data, 0, 0, aw_wait, w_wait);
  endfunction

  // Queue a write offered on both channels in cycle edge_at
  function automatic int unsigned axi_push_at(longint unsigned edge_at, logic [11:0] addr,
                                              logic [31:0] data);
    return axi_push_timed(addr, data, edge_at, edge_at);
  endfunction

  // Queue one read and return its id
  function automatic int unsigned axi_read_push(logic [11:0] addr, longint unsigned start = 0);
    axi_item_t item;
    item.id = read_next_id++;
    item.addr = addr;
    item.data = '0;
    item.start = start;
    item.delay = 0;
    if (axi_ar_gap_percent > 0 && $urandom_range(99) < axi_ar_gap_percent)
      item.delay = $urandom_range(1, axi_gap_max);
    ar_items.push_back(item);
    return item.id;
  endfunction

  // Whether the head of a channel is offered in the next cycle
  function automatic bit item_due(ref axi_item_t items[$]);
    if (items.size() == 0) return 1'b0;
    if (cycle + 1 < items[0].start) return 1'b0;
    if (items[0].delay > 0) begin
      items[0].delay--;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Drive AW, W and AR, each from its own queue and held until its handshake
  always @(posedge clk or negedge rst_n) begin : axi_driver
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      arvalid <= 1'b0;
      aw_items.delete();
      w_items.delete();
      ar_items.delete();
    end else begin
      if (awvalid && awready) void'(aw_items.pop_front());
      if (wvalid && wready) void'(w_items.pop_front());
      if (arvalid && arready) void'(ar_items.pop_front());

      if (item_due(aw_items)) begin
        awvalid <= 1'b1;
        awaddr  <= aw_items[0].addr;
      end else awvalid <= 1'b0;
      if (item_due(w_items)) begin
        wvalid <= 1'b1;
        wdata  <= w_items[0].data;
      end else wvalid <= 1'b0;
      if (item_due(ar_items)) begin
        arvalid <= 1'b1;
        araddr  <= ar_items[0].addr;
      end else arvalid <= 1'b0;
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

  // Monitor state: payloads held, handshakes paired, the window's buffers
  bit axi_open = 1'b0;
  bit aw_was_waiting = 1'b0;
  bit w_was_waiting = 1'b0;
  bit ar_was_waiting = 1'b0;
  bit b_was_waiting = 1'b0;
  bit r_was_waiting = 1'b0;
  logic [11:0] aw_seen;
  logic [31:0] w_seen;
  logic [11:0] ar_seen;
  logic [1:0] b_seen;
  logic [31:0] r_seen;
  logic [1:0] r_resp_seen;
  longint unsigned b_held_run = 0;
  longint unsigned r_held_run = 0;
  logic [11:0] aw_unpaired[$];
  logic [31:0] w_unpaired[$];
  axi_exec_t writes_pending[$];
  axi_exec_t reads_pending[$];
  int unsigned aw_held = 0;
  int unsigned w_held = 0;
  int unsigned ar_held = 0;
  int unsigned b_waiting = 0;
  int unsigned r_waiting = 0;
  bit b_head_seen = 1'b0;
  bit r_head_seen = 1'b0;

  function automatic void exact_check(bit cond, string text);
    axi_exact_checks++;
    if (!cond) fail({"AXI timing: ", text});
  endfunction

  always @(posedge clk) begin : axi_monitor
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid)
        fail($sformatf({"AXI ready or valid high in reset (awready %0b wready %0b arready %0b ",
                        "bvalid %0b rvalid %0b)"}, awready, wready, arready, bvalid, rvalid));
      write_lost_count += write_next_id - write_done;
      read_lost_count += read_next_id - read_done;
      write_sent = write_next_id;
      write_done = write_next_id;
      read_sent = read_next_id;
      read_done = read_next_id;
      axi_open = 1'b0;
      aw_was_waiting = 1'b0;
      w_was_waiting = 1'b0;
      ar_was_waiting = 1'b0;
      b_was_waiting = 1'b0;
      r_was_waiting = 1'b0;
      b_held_run = 0;
      r_held_run = 0;
      aw_unpaired.delete();
      w_unpaired.delete();
      writes_pending.delete();
      reads_pending.delete();
      aw_held = 0;
      w_held = 0;
      ar_held = 0;
      b_waiting = 0;
      r_waiting = 0;
      b_head_seen = 1'b0;
      r_head_seen = 1'b0;
    end else begin
      automatic bit aw_fire = awvalid && awready;
      automatic bit w_fire = wvalid && wready;
      automatic bit ar_fire = arvalid && arready;
      automatic bit b_fire = bvalid && bready;
      automatic bit r_fire = rvalid && rready;
      automatic bit write_exec = 1'b0;
      automatic bit read_exec = 1'b0;

      // Check the master side: valid held until ready, payload stable
      if (aw_was_waiting && !(awvalid && awaddr == aw_seen))
        fail("agent dropped or changed AW before its handshake");
      if (w_was_waiting && !(wvalid && wdata == w_seen))
        fail("agent dropped or changed W before its handshake");
      if (ar_was_waiting && !(arvalid && araddr == ar_seen))
        fail("agent dropped or changed AR before its handshake");

      // Check the block side: response held until ready, payload stable
      if (b_was_waiting && !(bvalid && bresp == b_seen))
        fail($sformatf("B dropped or changed before BREADY (bvalid %0b bresp %0d, held %0d)",
                       bvalid, bresp, b_seen));
      if (r_was_waiting && !(rvalid && rdata == r_seen && rresp == r_resp_seen))
        fail($sformatf("R dropped or changed before RREADY (rvalid %0b rdata 0x%08h, held 0x%08h)",
                       rvalid, rdata, r_seen));

      // Open the window in the first cycle of key_ready_o after reset
      if (!axi_open && !key_ready && (awready || wready || arready))
        fail($sformatf("AXI ready high before key_ready_o rose after reset (%0b %0b %0b)", awready,
                       wready, arready));
      if (!axi_open && key_ready) begin
        axi_open = 1'b1;
        if (axi_exact)
          exact_check(awready && wready && arready,
                      $sformatf("readies %0b %0b %0b in the first cycle of key_ready_o", awready,
                                wready, arready));
      end

      // Compare readies and response valids with the buffers of the specification
      if (axi_exact && axi_open) begin
        exact_check(awready == (aw_held < 2), $sformatf("awready %0b with %0d AW entries held",
                                                        awready, aw_held));
        exact_check(wready == (w_held < 2), $sformatf("wready %0b with %0d W entries held", wready,
                                                      w_held));
        exact_check(arready == (ar_held < 2), $sformatf("arready %0b with %0d AR entries held",
                                                        arready, ar_held));
        exact_check(bvalid == (b_waiting > 0), $sformatf("bvalid %0b with %0d responses waiting",
                                                         bvalid, b_waiting));
        exact_check(rvalid == (r_waiting > 0), $sformatf("rvalid %0b with %0d responses waiting",
                                                         rvalid, r_waiting));
      end

      // Execute the oldest accepted write and read unless two responses wait
      if (writes_pending.size() > 0 && writes_pending[0].cycle < cycle && b_waiting < 2) begin
        automatic axi_exec_t entry = writes_pending.pop_front();
        write_exec = 1'b1;
        if (axi_exact) write_exec_cycle[entry.id] = cycle;
        entry.cycle = cycle;
        if (axi_log_on) axi_exec_log.push_back(entry);
      end
      if (reads_pending.size() > 0 && reads_pending[0].cycle < cycle && r_waiting < 2) begin
        automatic axi_exec_t entry = reads_pending.pop_front();
        read_exec = 1'b1;
        if (axi_exact) read_exec_cycle[entry.id] = cycle;
        entry.cycle = cycle;

        // Log the read ahead of a write of the same cycle, which it must not see
        if (axi_log_on) begin
          if (write_exec) axi_exec_log.insert(axi_exec_log.size() - 1, entry);
          else axi_exec_log.push_back(entry);
        end
      end

      // Record the first cycle of each response at the head
      if (bvalid && !b_head_seen) begin
        if (axi_exact) write_b_first[write_done] = cycle;
        b_head_seen = 1'b1;
      end
      if (rvalid && !r_head_seen) begin
        if (axi_exact) read_r_first[read_done] = cycle;
        r_head_seen = 1'b1;
      end

      // Take the responses in order
      if (b_fire) begin
        if (write_done >= write_sent) fail("B handshake with no write outstanding");
        else begin
          write_resp[write_done] = bresp;
          if (bresp != RespOkay) write_slverr_count++;
          write_done++;
        end
        b_head_seen = 1'b0;
      end
      if (r_fire) begin
        if (read_done >= read_sent) fail("R handshake with no read outstanding");
        else begin
          read_data[read_done] = rdata;
          read_resp[read_done] = rresp;
          read_done++;
        end
        r_head_seen = 1'b0;
      end

      // Pair AW and W, a write being accepted with the later of the two
      if (aw_fire) aw_unpaired.push_back(awaddr);
      if (w_fire) w_unpaired.push_back(wdata);
      if (aw_unpaired.size() > axi_aw_ahead_max) axi_aw_ahead_max = aw_unpaired.size();
      if (w_unpaired.size() > axi_w_ahead_max) axi_w_ahead_max = w_unpaired.size();
      if (aw_unpaired.size() > 0 && w_unpaired.size() > 0) begin
        automatic axi_exec_t entry;
        entry.cycle = cycle;
        entry.write = 1'b1;
        entry.id = write_sent;
        entry.addr = aw_unpaired.pop_front();
        entry.data = w_unpaired.pop_front();
        writes_pending.push_back(entry);
        write_taken_cycle[write_sent] = cycle;
        if (entry.addr == RegCmd) begin
          last_cmd_cycle = cycle;
          if (arm_slot_on_cmd) slot_armed = 1'b1;
          if (entry.data[2:0] == 3'(OpFlip)) sb_flip_pushed();
        end
        write_sent++;
      end
      if (ar_fire) begin
        automatic axi_exec_t entry;
        entry.cycle = cycle;
        entry.write = 1'b0;
        entry.id = read_sent;
        entry.addr = araddr;
        entry.data = '0;
        reads_pending.push_back(entry);
        read_taken_cycle = cycle;
        read_taken_at[read_sent] = cycle;
        read_sent++;
      end

      // Move the buffer counts to the next cycle
      aw_held = aw_held + 32'(aw_fire) - 32'(write_exec);
      w_held = w_held + 32'(w_fire) - 32'(write_exec);
      ar_held = ar_held + 32'(ar_fire) - 32'(read_exec);
      b_waiting = b_waiting + 32'(write_exec) - 32'(b_fire);
      r_waiting = r_waiting + 32'(read_exec) - 32'(r_fire);

      // Bound what can be outstanding: two held requests and two held responses
      if (write_sent - write_done > 4)
        fail($sformatf("%0d writes accepted without a response", write_sent - write_done));
      if (read_sent - read_done > 4)
        fail($sformatf("%0d reads accepted without a response", read_sent - read_done));
      if (bvalid && !bready) axi_w_blocked_by_b += awvalid || wvalid;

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

  task automatic wait_read(int unsigned id, output logic [31:0] data, output logic [1:0] resp);
    int unsigned start_reset = reset_count;
    while (read_done <= id && reset_count == start_reset) @(posedge clk);
    if (read_resp.exists(id)) begin
      data = read_data[id];
      resp = read_resp[id];
      read_data.delete(id);
      read_resp.delete(id);
    end else begin
      data = 'x;
      resp = 2'bxx;
    end
  endtask

  task automatic wait_reads_idle();
    int unsigned start_reset = reset_count;
    while (read_done != read_next_id && reset_count == start_reset) @(posedge clk);
  endtask

  task automatic axi_write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp);
    int unsigned id = axi_push(addr, data);
    wait_write(id, resp);
  endtask

  task automatic axi_read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned id = axi_read_push(addr);
    wait_read(id, data, resp);
  endtask

  // Offer a write in one cycle and check that it is accepted there
  task automatic write_at(longint unsigned edge_at, logic [11:0] addr, logic [31:0] value,
                          output int unsigned id);
    int unsigned start_reset = reset_count;
    id = axi_push_at(edge_at, addr, value);
    while (write_sent <= id && reset_count == start_reset) @(posedge clk);
    if (reset_count == start_reset)
      check(write_taken_cycle[id] == edge_at, $sformatf("write meant for cycle %0d taken in %0d",
                                                        edge_at, write_taken_cycle[id]));
  endtask

  // Offer a write and a read in one cycle and collect both answers
  task automatic write_beside_read(longint unsigned edge_at, logic [11:0] write_addr,
                                   logic [31:0] write_value, logic [11:0] read_addr,
                                   output logic [1:0] write_answer, output logic [31:0] read_value,
                                   output logic [1:0] read_answer);
    int unsigned write_id;
    int unsigned read_id;
    write_id = axi_push_at(edge_at, write_addr, write_value);
    read_id  = axi_read_push(read_addr, edge_at);
    wait_read(read_id, read_value, read_answer);
    wait_write(write_id, write_answer);
    check(write_taken_cycle[write_id] == edge_at && read_taken_at[read_id] == edge_at,
          $sformatf("write accepted in cycle %0d and read in %0d, both meant for %0d",
                    write_taken_cycle[write_id], read_taken_at[read_id], edge_at));
  endtask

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

  // Push a READ command word and collect READBACK, with valid low when a command error ends it
  task automatic read_raw(logic [31:0] command, int unsigned words,
                          output logic [StagingBits-1:0] value, output bit valid,
                          input int unsigned limit = 200000, input int unsigned interval = 4);
    logic [31:0] engine;
    logic [31:0] word;
    longint unsigned start;
    value = '0;
    valid = 1'b0;
    reg_write(RegCmd, command);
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
      if (cycle - start > limit) begin
        fail($sformatf("read-back valid never set after CMD 0x%08h", command));
        return;
      end
      wait_cycles(interval);
    end
    valid = 1'b1;
    for (int unsigned k = 0; k < words; k++) begin
      reg_read(RegReadbackBase + 12'(4 * k), word);
      value[32*k+:32] = word;
    end
  endtask

  // Read a table entry through READBACK
  task automatic table_read(cay_table_e table_id, int unsigned index, int unsigned words,
                            output logic [StagingBits-1:0] value, input bit clear = 1'b0);
    bit valid;
    read_raw(cmd_word(OpRead, table_id, index, clear), words, value, valid);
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
