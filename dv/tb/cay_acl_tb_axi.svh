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

  // Drive AW and W together and keep one request on the channel at a time
  always @(posedge clk or negedge rst_n) begin : write_driver
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      write_queue.delete();
      write_lost_count += write_next_id - write_done;
      write_sent = write_next_id;
      write_done = write_next_id;
    end else begin
      automatic bit aw_left = awvalid && !awready;
      automatic bit w_left = wvalid && !wready;

      // Record a request taken at this edge
      if ((awvalid || wvalid) && !aw_left && !w_left) begin
        write_taken_cycle[write_sent] = cycle;
        if (awaddr == RegCmd) begin
          last_cmd_cycle = cycle;
          if (arm_slot_on_cmd) slot_armed = 1'b1;
          if (wdata[2:0] == 3'(OpFlip)) sb_flip_pushed();
        end
        write_sent++;
      end

      // Present the next request
      if (aw_left || w_left) begin
        awvalid <= aw_left;
        wvalid  <= w_left;
      end else if (write_queue.size() > 0) begin
        automatic cay_axi_write_t request = write_queue.pop_front();
        awvalid <= 1'b1;
        wvalid  <= 1'b1;
        awaddr  <= request.addr;
        wdata   <= request.data;
      end else begin
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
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
      do @(posedge clk); while (!(rst_n && rvalid) && reset_count == start_reset);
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
