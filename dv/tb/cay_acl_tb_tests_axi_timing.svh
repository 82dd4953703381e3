// AXI4-Lite window timing tests

  // Register model state, stepped in execute order
  bit model_frozen = 1'b0;
  logic [4:0] model_irq_enable = '0;
  logic [4:0] model_status = '0;
  int unsigned model_fifo = 0;
  int unsigned model_pushes = 0;
  int unsigned model_taken = 0;
  bit model_readback_valid = 1'b0;
  bit model_epoch = 1'b0;
  logic [31:0] model_lookups = '0;
  logic [31:0] model_banks = '0;
  logic [31:0] model_readback[StagingWords];
  logic [31:0] model_staging[2];
  logic [63:0] model_actions[int unsigned];
  longint unsigned model_writes = 0;
  longint unsigned model_reads = 0;
  longint unsigned model_slverr = 0;
  longint unsigned model_overflows = 0;
  longint unsigned model_flushes = 0;

  localparam int unsigned ActionBase = 1700;
  localparam int unsigned ActionSpan = 40;

  typedef enum int unsigned {
    KindId,
    KindVersion,
    KindBuild,
    KindEngine,
    KindStatus,
    KindIrqEnable,
    KindFifoFree,
    KindCmd,
    KindLookups,
    KindBanks,
    KindData,
    KindReadback,
    KindUnmapped
  } reg_kind_e;

  function automatic reg_kind_e reg_kind(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return KindUnmapped;
    if (addr >= RegDataBase && addr <= RegDataBase + 12'd128) return KindData;
    if (addr >= RegReadbackBase && addr <= RegReadbackBase + 12'd128) return KindReadback;
    case (addr)
      RegId: return KindId;
      RegVersion: return KindVersion;
      RegBuild: return KindBuild;
      RegEngine: return KindEngine;
      RegStatus: return KindStatus;
      RegIrqEnable: return KindIrqEnable;
      RegFifoFree: return KindFifoFree;
      RegCmd: return KindCmd;
      RegLookups: return KindLookups;
      RegBanks: return KindBanks;
      default: return KindUnmapped;
    endcase
  endfunction

  // Addresses for random traffic
  logic [11:0] read_only_regs[] = '{
      RegId,
      RegVersion,
      RegBuild,
      RegEngine,
      RegFifoFree,
      RegLookups,
      RegBanks,
      RegReadbackBase,
      RegReadbackBase + 12'd4,
      RegReadbackBase + 12'd128
  };
  logic [11:0] unmapped_regs[] = '{
      12'h028,
      12'h0FC,
      12'h184,
      12'h1FC,
      12'h284,
      12'hFFC,
      12'h001,
      12'h012,
      12'h016,
      12'h102,
      12'h203
  };

  function automatic logic [11:0] pick(logic [11:0] list[]);
    return list[$urandom_range(list.size()-1)];
  endfunction

  function automatic logic [11:0] random_data_reg(int unsigned low = 0);
    return RegDataBase + 12'(4 * $urandom_range(low, StagingWords - 1));
  endfunction

  function automatic logic [11:0] random_read_reg();
    int unsigned draw = $urandom_range(99);
    if (draw < 20) return RegFifoFree;
    if (draw < 38) return RegStatus;
    if (draw < 50) return RegEngine;
    if (draw < 64) return RegIrqEnable;
    if (draw < 70) return RegCmd;
    if (draw < 76) return random_data_reg();
    if (draw < 84) return pick(read_only_regs);
    if (draw < 88) return RegReadbackBase + 12'(4 * $urandom_range(StagingWords - 1));
    return pick(unmapped_regs);
  endfunction

  // Take the values that no write can change from the block itself
  task automatic model_snapshot(bit frozen);
    logic [31:0] value;
    model_frozen = frozen;
    reg_read(RegIrqEnable, value);
    model_irq_enable = value[4:0];
    reg_read(RegStatus, value);
    model_status = value[4:0];
    reg_read(RegEngine, value);
    model_epoch = value[EngineEpoch];
    model_readback_valid = value[EngineReadback];
    reg_read(RegLookups, model_lookups);
    reg_read(RegBanks, model_banks);
    for (int unsigned k = 0; k < StagingWords; k++)
      reg_read(RegReadbackBase + 12'(4 * k), model_readback[k]);
    reg_read(RegFifoFree, value);
    if (frozen) begin
      check(value <= CmdFifoDepth, $sformatf("FIFO_FREE %0d above the depth", value));
      model_fifo = CmdFifoDepth - int'(value);
    end else
      check(value == CmdFifoDepth, $sformatf("FIFO_FREE %0d with the engine idle", value));
    model_pushes = 0;
    model_taken = 0;
  endtask

  function automatic void model_write(axi_exec_t e);
    logic [1:0] expected = RespOkay;
    reg_kind_e kind = reg_kind(e.addr);
    model_writes++;
    case (kind)
      KindIrqEnable: model_irq_enable = e.data[4:0];
      KindStatus: begin
        // Flush only when a written one meets a command error bit that is set
        if ((e.data[3:0] & model_status[3:0]) != 0) begin
          model_fifo = 0;
          model_flushes++;
        end
        model_status = model_status & ~e.data[4:0];
      end
      KindCmd, KindData: begin
        if (kind == KindCmd && e.data[2:0] == 3'(OpRead)) model_readback_valid = 1'b0;
        if (model_frozen) begin
          if (model_fifo == CmdFifoDepth) begin
            expected = RespSlverr;
            model_status[StatusOverflow] = 1'b1;
            model_overflows++;
          end else model_fifo++;
        end else begin
          model_pushes++;
          if (kind == KindData && e.addr == RegDataBase) model_staging[0] = e.data;
          if (kind == KindData && e.addr == RegDataBase + 12'd4) model_staging[1] = e.data;
          if (kind == KindCmd && e.data[2:0] == 3'(OpWrite) && e.data[8:4] == 5'(TableAction))
            model_actions[int'(e.data[31:16])] = {model_staging[1], model_staging[0]};
        end
      end
      default: expected = RespSlverr;
    endcase
    if (expected == RespSlverr) model_slverr++;
    if (!write_resp.exists(e.id))
      fail($sformatf("write %0d to 0x%03h has no response", e.id, e.addr));
    else
      check(write_resp[e.id] == expected,
            $sformatf("write %0d of 0x%08h to 0x%03h executed in cycle %0d answered %0d, expected %0d",
                      e.id, e.data, e.addr, e.cycle, write_resp[e.id], expected));
  endfunction

  function automatic void model_read(axi_exec_t e);
    logic [31:0] expected = '0;
    logic [31:0] care = '1;
    logic [1:0] expected_resp = RespOkay;
    logic [31:0] seen;
    reg_kind_e kind = reg_kind(e.addr);
    model_reads++;
    if (!read_resp.exists(e.id)) begin
      fail($sformatf("read %0d of 0x%03h has no response", e.id, e.addr));
      return;
    end
    seen = read_data[e.id];
    case (kind)
      KindId: expected = IdValue;
      KindVersion: expected = VersionValue;
      KindBuild: expected = {29'd0, CountersEn, PortRangeEn, SrcTrieEn};
      KindEngine: begin
        expected[EngineEpoch] = model_epoch;
        expected[EngineInit] = 1'b1;
        expected[EngineReadback] = model_readback_valid;
        expected[EngineBusy] = model_frozen;
        expected[EngineDrain] = model_frozen;
        if (!model_frozen) care[EngineBusy] = 1'b0;
      end
      KindStatus: expected = 32'(model_status);
      KindIrqEnable: expected = 32'(model_irq_enable);
      KindFifoFree: begin
        if (model_frozen) expected = 32'(CmdFifoDepth - model_fifo);
        else begin
          // Bound what the engine has taken: no less than at the last read, no more than pushed
          int unsigned taken = int'(seen) + model_pushes - CmdFifoDepth;
          care = '0;
          check(seen <= CmdFifoDepth && int'(seen) + model_pushes >= CmdFifoDepth
                && taken >= model_taken && taken <= model_pushes,
                $sformatf("FIFO_FREE %0d in cycle %0d after %0d pushes, %0d taken before", seen,
                          e.cycle, model_pushes, model_taken));
          model_taken = taken;
        end
      end
      KindLookups: expected = model_lookups;
      KindBanks: expected = model_banks;
      KindReadback: expected = model_readback[(e.addr-RegReadbackBase)/4];
      KindCmd, KindData: expected = '0;
      default: expected_resp = RespSlverr;
    endcase
    check((seen & care) == (expected & care) && read_resp[e.id] == expected_resp,
          $sformatf({"read %0d of 0x%03h executed in cycle %0d returned 0x%08h (%0d), ",
                     "expected 0x%08h (%0d)"}, e.id, e.addr, e.cycle, seen, read_resp[e.id],
                    expected, expected_resp));
    read_data.delete(e.id);
    read_resp.delete(e.id);
  endfunction

  // Step the model over the log, a read ahead of the write executed in its cycle
  function automatic void model_run_log();
    foreach (axi_exec_log[i]) begin
      if (axi_exec_log[i].write) model_write(axi_exec_log[i]);
      else model_read(axi_exec_log[i]);
    end
    axi_exec_log.delete();
  endfunction

  // Push a write list and a read list together and check every answer
  task automatic model_traffic(cay_axi_write_t writes[$], logic [11:0] reads[$]);
    axi_exec_log.delete();
    axi_log_on = 1'b1;
    foreach (writes[i]) void'(axi_push(writes[i].addr, writes[i].data));
    foreach (reads[i]) void'(axi_read_push(reads[i]));
    wait_writes_idle();
    wait_reads_idle();
    axi_log_on = 1'b0;
    model_run_log();
    wait_cycles(4);
    check(irq == ((model_status & model_irq_enable) != 0),
          $sformatf("irq_o %0b with STATUS 0x%02h and IRQ_ENABLE 0x%02h", irq, model_status,
                    model_irq_enable));
  endtask

  function automatic void set_knobs(int unsigned skew, int unsigned ar_gap, int unsigned b_low,
                                    int unsigned r_low, int unsigned stall);
    axi_skew_percent = skew;
    axi_gap_max = 4;
    axi_ar_gap_percent = ar_gap;
    axi_bready_low_percent = b_low;
    axi_rready_low_percent = r_low;
    axi_stall_max = stall;
  endfunction

  // Hold a FLIP in its drain behind a stalled sink, so that the engine takes no entry
  task automatic freeze_engine();
    logic [31:0] value;
    bit moved;
    sink_ready_percent = 100;
    sink_stall = 1'b1;
    send_keys(any_rule(0), 16);
    while (key_script.size() > 0 || key_valid) @(posedge clk);
    wait_cycles(Latency + 8);
    reg_write(RegCmd, cmd_word(OpFlip, TableClass, 0, 1'b0));
    wait_flip(moved);
    reg_read(RegEngine, value);
    check(value[EngineDrain] && value[EngineBusy],
          $sformatf("ENGINE 0x%02h, no drain pending under the stalled sink", value));
  endtask

  task automatic thaw_engine();
    sink_stall = 1'b0;
    wait_engine_idle();
    wait_results();
  endtask

  // Random writes for the running engine, with ACTION writes the engine executes
  function automatic void running_writes(ref cay_axi_write_t q[$], input int unsigned actions,
                                         input int unsigned others);
    cay_axi_write_t w;
    int unsigned pushes = 0;
    while (actions > 0 || others > 0) begin
      if (actions > 0 && $urandom_range(actions + others - 1) < actions) begin
        logic [63:0] action = {$urandom(), $urandom()};
        push_write(q, TableAction, ActionBase + $urandom_range(ActionSpan - 1), StagingBits'(action),
                   ActionImageBits);
        pushes += 3;
        actions--;
        continue;
      end
      others--;
      case ($urandom_range(5))
        0: begin
          w.addr = RegIrqEnable;
          w.data = $urandom();
        end
        1: begin
          w.addr = RegStatus;
          w.data = $urandom() & 32'hFFFF_FFF0;
        end
        2: begin
          w.addr = pick(read_only_regs);
          w.data = $urandom();
        end
        3: begin
          w.addr = pick(unmapped_regs);
          w.data = $urandom();
        end
        default: begin
          if (pushes + 3 * actions < 60) begin
            w.addr = random_data_reg(2);
            pushes++;
          end else w.addr = RegIrqEnable;
          w.data = $urandom();
        end
      endcase
      q.push_back(w);
    end
  endfunction

  // Random writes for the frozen engine: pushes that fill the FIFO, then a STATUS write that
  // flushes only when it clears a command error that is set
  function automatic void frozen_writes(ref cay_axi_write_t q[$], input int unsigned count);
    cay_axi_write_t w;
    int unsigned opcodes[] = '{0, 1, 2, 2, 4, 5, 6, 7};
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned draw = $urandom_range(99);
      w.data = $urandom();
      if (draw < 38) w.addr = random_data_reg();
      else if (draw < 65) begin
        w.addr = RegCmd;
        w.data[2:0] = 3'(opcodes[$urandom_range(opcodes.size()-1)]);
      end else if (draw < 77) w.addr = RegIrqEnable;
      else if (draw < 83) begin
        w.addr = RegStatus;
        w.data[3:0] = 4'h0;
      end else if (draw < 91) w.addr = pick(read_only_regs);
      else w.addr = pick(unmapped_regs);
      q.push_back(w);
    end
    w.addr = RegStatus;
    w.data = $urandom() | 32'(1 << $urandom_range(3));
    q.push_back(w);
  endfunction

  // Random valid and ready on all five channels against the register model
  task automatic test_axi_random();
    cay_axi_write_t q[$];
    logic [11:0] reads[$];
    logic [StagingBits-1:0] readback;
    logic [31:0] value;

    wait_ready();

    // Zero the actions the running rounds write
    note($sformatf("zero actions %0d to %0d", ActionBase, ActionBase + ActionSpan - 1));
    for (int unsigned i = 0; i < ActionSpan; i++) begin
      push_write(q, TableAction, ActionBase + i, '0, ActionImageBits);
      model_actions[ActionBase+i] = '0;
    end
    stream(q);
    wait_engine_idle();

    // Run rounds of at most 60 pushes with the engine draining
    for (int unsigned round = 0; round < 12; round++) begin
      case (round % 4)
        0: set_knobs(50, 30, 25, 25, 6);
        1: set_knobs(0, 0, 0, 0, 1);
        2: set_knobs(80, 50, 50, 10, 10);
        default: set_knobs(30, 10, 10, 50, 3);
      endcase
      model_snapshot(1'b0);
      q.delete();
      reads.delete();
      running_writes(q, $urandom_range(4, 16), $urandom_range(20, 60));
      repeat (q.size() + $urandom_range(20)) reads.push_back(random_read_reg());
      note($sformatf("running round %0d: %0d writes, %0d reads, skew %0d%%, BREADY low %0d%%, %s",
                     round, q.size(), reads.size(), axi_skew_percent, axi_bready_low_percent,
                     $sformatf("RREADY low %0d%%", axi_rready_low_percent)));
      model_traffic(q, reads);
      wait_engine_idle();
    end

    // Check the ACTION writes through the engine
    set_knobs(0, 0, 0, 0, 1);
    note("ACTION entries after the running rounds");
    for (int unsigned i = 0; i < ActionSpan; i++) begin
      table_read(TableAction, ActionBase + i, 2, readback);
      check(readback[63:0] == model_actions[ActionBase+i],
            $sformatf("action %0d holds 0x%016h, expected 0x%016h", ActionBase + i, readback[63:0],
                      model_actions[ActionBase+i]));
    end
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h after the running rounds", value));

    // Run rounds with the engine frozen, so that FIFO_FREE and overflow are exact
    note("engine held in a FLIP drain");
    freeze_engine();
    model_snapshot(1'b1);
    check(model_fifo == 0, $sformatf("%0d FIFO entries under the drain, expected none", model_fifo));
    for (int unsigned round = 0; round < 8; round++) begin
      case (round % 4)
        0: set_knobs(50, 30, 30, 30, 6);
        1: set_knobs(0, 0, 0, 0, 1);
        2: set_knobs(80, 50, 10, 50, 10);
        default: set_knobs(20, 10, 50, 10, 3);
      endcase
      q.delete();
      reads.delete();
      frozen_writes(q, $urandom_range(110, 150));
      repeat (q.size()) reads.push_back(random_read_reg());
      note($sformatf("frozen round %0d: %0d writes, %0d reads, FIFO at %0d entries", round, q.size(),
                     reads.size(), model_fifo));
      model_traffic(q, reads);
    end

    // Overflow the FIFO unless a command error is set, so that the clear below flushes it
    set_knobs(0, 0, 0, 0, 1);
    read_status(value);
    if ((value & 32'(CommandErrorMask)) == 0) begin
      q.delete();
      reg_read(RegFifoFree, value);
      repeat (value + 1) q.push_back('{addr: RegDataBase, data: 32'h0});
      stream_blind(q);
      wait_writes_idle();
    end

    // Empty the FIFO, clear STATUS and let the FLIP finish
    reg_write(RegStatus, 32'h1F);
    thaw_engine();
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h once the FLIP finished behind the flush", value));
    reg_read(RegFifoFree, value);
    check(value == CmdFifoDepth, $sformatf("FIFO_FREE %0d at the end", value));

    note($sformatf("model: %0d writes (%0d SLVERR, %0d overflows, %0d flushes), %0d reads checked",
                   model_writes, model_slverr, model_overflows, model_flushes, model_reads));
    note($sformatf("B held %0d cycles (longest %0d), R held %0d cycles (longest %0d)",
                   axi_b_held_cycles, axi_b_held_max, axi_r_held_cycles, axi_r_held_max));
    note($sformatf("AW up to %0d ahead of W, W up to %0d ahead of AW", axi_aw_ahead_max,
                   axi_w_ahead_max));
    check(model_overflows > 0 && model_flushes > 0, "no overflow or flush reached");
    check(axi_aw_ahead_max >= 2 && axi_w_ahead_max >= 2, "AW and W never two apart");
    check(axi_b_held_max > 1 && axi_r_held_max > 1, "no response held for more than a cycle");
  endtask

  // Handshake counts of one burst
  typedef struct {
    int unsigned     count;
    longint unsigned first;
    longint unsigned last;
  } burst_t;

  function automatic void burst_add(ref burst_t b, input bit fire);
    if (!fire) return;
    if (b.count == 0) b.first = cycle;
    b.last = cycle;
    b.count++;
  endfunction

  function automatic string burst_text(string name, burst_t b);
    if (b.count == 0) return $sformatf("%s none", name);
    return $sformatf("%s %0d in %0d cycles (%.3f per cycle)", name, b.count, b.last - b.first + 1,
                     real'(b.count) / real'(b.last - b.first + 1));
  endfunction

  function automatic void burst_check(string name, burst_t b, int unsigned count);
    check(b.count == count && b.last - b.first + 1 == count,
          $sformatf("%s, expected %0d in %0d consecutive cycles", burst_text(name, b), count, count));
  endfunction

  // Count handshakes on every channel until the agent and the responses are idle
  task automatic burst_watch(output burst_t aw, output burst_t w, output burst_t b,
                             output burst_t ar, output burst_t r);
    aw = '{0, 0, 0};
    w  = '{0, 0, 0};
    b  = '{0, 0, 0};
    ar = '{0, 0, 0};
    r  = '{0, 0, 0};
    do begin
      @(posedge clk);
      burst_add(aw, awvalid && awready);
      burst_add(w, wvalid && wready);
      burst_add(b, bvalid && bready);
      burst_add(ar, arvalid && arready);
      burst_add(r, rvalid && rready);
    end while (write_done != write_next_id || read_done != read_next_id);
  endtask

  // Cycles from acceptance to the first cycle of the response
  function automatic void response_delay(bit write, int unsigned first_id, int unsigned count,
                                         output int unsigned low, output int unsigned high);
    low  = '1;
    high = 0;
    for (int unsigned id = first_id; id < first_id + count; id++) begin
      longint unsigned delay;
      if (write) delay = write_b_first[id] - write_taken_cycle[id];
      else delay = read_r_first[id] - read_taken_at[id];
      if (delay < low) low = int'(delay);
      if (delay > high) high = int'(delay);
    end
  endfunction

  // One write and one read per cycle with BREADY and RREADY high
  task automatic test_axi_throughput();
    localparam int unsigned Burst = 64;
    burst_t aw, w, b, ar, r;
    int unsigned first_write;
    int unsigned first_read;
    int unsigned low;
    int unsigned high;
    logic [11:0] reads[$];
    cay_axi_write_t q[$];
    logic [StagingBits-1:0] readback;
    logic [63:0] action = 64'hC0DE_0064_FACE_0001;
    logic [31:0] value;
    int unsigned errors_before;

    set_knobs(0, 0, 0, 0, 1);
    wait_ready();
    model_snapshot(1'b0);

    // Write IRQ_ENABLE 64 times back to back
    note($sformatf("%0d IRQ_ENABLE writes back to back", Burst));
    first_write = write_next_id;
    axi_exec_log.delete();
    axi_log_on = 1'b1;
    for (int unsigned i = 0; i < Burst; i++) void'(axi_push(RegIrqEnable, 32'(i)));
    burst_watch(aw, w, b, ar, r);
    response_delay(1'b1, first_write, Burst, low, high);
    note($sformatf("writes: %s, %s, %s", burst_text("AW", aw), burst_text("W", w), burst_text("B", b)));
    note($sformatf("writes: %0d to %0d cycles from acceptance to bvalid", low, high));
    burst_check("AW", aw, Burst);
    burst_check("W", w, Burst);
    burst_check("B", b, Burst);
    check(low == 2 && high == 2, $sformatf("write answered %0d to %0d cycles after acceptance", low,
                                           high));

    // Read 64 registers back to back
    note($sformatf("%0d reads back to back", Burst));
    first_read = read_next_id;
    for (int unsigned i = 0; i < Burst; i++) void'(axi_read_push(random_read_reg()));
    burst_watch(aw, w, b, ar, r);
    response_delay(1'b0, first_read, Burst, low, high);
    note($sformatf("reads: %s, %s", burst_text("AR", ar), burst_text("R", r)));
    note($sformatf("reads: %0d to %0d cycles from acceptance to rvalid", low, high));
    burst_check("AR", ar, Burst);
    burst_check("R", r, Burst);
    check(low == 2 && high == 2, $sformatf("read answered %0d to %0d cycles after acceptance", low,
                                           high));

    // Write and read IRQ_ENABLE together, each read against the writes before it
    note($sformatf("%0d writes and %0d reads of IRQ_ENABLE together", Burst, Burst));
    first_write = write_next_id;
    first_read = read_next_id;
    for (int unsigned i = 0; i < Burst; i++) begin
      void'(axi_push(RegIrqEnable, 32'(i + 7)));
      void'(axi_read_push(RegIrqEnable));
    end
    burst_watch(aw, w, b, ar, r);
    note($sformatf("together: %s, %s, %s, %s", burst_text("AW", aw), burst_text("B", b),
                   burst_text("AR", ar), burst_text("R", r)));
    burst_check("AW", aw, Burst);
    burst_check("W", w, Burst);
    burst_check("B", b, Burst);
    burst_check("AR", ar, Burst);
    burst_check("R", r, Burst);
    axi_log_on = 1'b0;
    model_run_log();
    for (int unsigned i = 1; i < Burst; i++)
      check(read_taken_at[first_read+i] == write_taken_cycle[first_write+i],
            $sformatf("write %0d and read %0d accepted in cycles %0d and %0d", i, i,
                      write_taken_cycle[first_write+i], read_taken_at[first_read+i]));

    // Push 63 DATA words and an ACTION WRITE back to back, then read the action
    note($sformatf("%0d CMD and DATA pushes back to back", Burst));
    for (int unsigned i = 0; i < Burst - 3; i++) begin
      cay_axi_write_t d;
      d.addr = RegDataBase + 12'(4 * (2 + i % (StagingWords - 2)));
      d.data = $urandom();
      q.push_back(d);
    end
    push_write(q, TableAction, ActionBase, StagingBits'(action), ActionImageBits);
    first_write = write_next_id;
    errors_before = write_slverr_count;
    stream_blind(q);
    burst_watch(aw, w, b, ar, r);
    response_delay(1'b1, first_write, Burst, low, high);
    note($sformatf("pushes: %s, %s, %0d to %0d cycles to bvalid", burst_text("AW", aw),
                   burst_text("B", b), low, high));
    burst_check("AW", aw, Burst);
    burst_check("W", w, Burst);
    burst_check("B", b, Burst);
    check(write_slverr_count == errors_before,
          $sformatf("%0d pushes answered SLVERR", write_slverr_count - errors_before));
    wait_engine_idle();
    table_read(TableAction, ActionBase, 2, readback);
    check(readback[63:0] == action, $sformatf("action 0x%016h after the pushes, expected 0x%016h",
                                              readback[63:0], action));
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h after the pushes", value));
  endtask

  // Write-one-to-clear of a command error followed in the next cycles by pushes
  task automatic status_clear_then_pushes(int unsigned arrangement, logic [63:0] action,
                                          int unsigned index, bit frozen);
    longint unsigned t;
    int unsigned ids[5];
    int unsigned free_ids[8];
    logic [31:0] words[5];
    logic [11:0] addrs[5];
    logic [31:0] value;
    logic [1:0] resp;
    logic [StagingBits-1:0] readback;
    logic [4:0] error_bit = frozen ? 5'h1 : 5'h2;
    string where = $sformatf("%s, %s", frozen ? "overflow under a drain" : "invalid command",
                             arrangement == 0 ? "AW with W" : (arrangement == 1 ? "AW ahead" : "W ahead"));

    addrs = '{RegStatus, RegDataBase, RegDataBase + 12'd4, RegCmd, RegCmd};
    words = '{32'(error_bit), action[31:0], action[63:32], cmd_word(OpWrite, TableAction, index, 1'b0),
              cmd_word(OpRead, TableAction, index, 1'b0)};
    wait_writes_idle();
    wait_reads_idle();
    t = cycle + 8;

    // Accept the five writes in cycles t to t + 4, the channels offset as arranged
    for (int unsigned i = 0; i < 5; i++) begin
      longint unsigned aw_at = t + i;
      longint unsigned w_at = t + i;
      if (arrangement == 1) aw_at = t + i - 2;
      if (arrangement == 2) w_at = t + i - 2;
      ids[i] = axi_push_timed(addrs[i], words[i], aw_at, w_at);
    end
    for (int unsigned i = 0; i < 8; i++) free_ids[i] = axi_read_push(RegFifoFree, t - 1 + i);
    wait_writes_idle();
    wait_reads_idle();

    // Check the answers, then STATUS once they are in
    reg_read(RegStatus, value);
    check(value[4:0] == 0, $sformatf("%s: STATUS 0x%02h after the clear", where, value));
    for (int unsigned i = 0; i < 5; i++) begin
      check(write_taken_cycle[ids[i]] == t + i,
            $sformatf("%s: write %0d accepted in cycle %0d, meant for %0d", where, i,
                      write_taken_cycle[ids[i]], t + i));
      check(write_resp[ids[i]] == RespOkay,
            $sformatf("%s: write %0d to 0x%03h answered %0d", where, i, addrs[i], write_resp[ids[i]]));
    end

    // FIFO_FREE: full up to the clear's execute cycle, empty after it, then one entry per push
    for (int unsigned i = 0; i < 8; i++) begin
      logic [31:0] expected;
      wait_read(free_ids[i], value, resp);
      if (!frozen) continue;
      expected = (i < 2) ? 0 : CmdFifoDepth - (i - 2 > 4 ? 4 : i - 2);
      check(value == expected,
            $sformatf("%s: FIFO_FREE %0d read %0d cycle(s) after the clear was accepted, expected %0d",
                      where, value, int'(i) - 1, expected));
    end

    // Let the engine run the pushes and compare the action it read back
    if (frozen) thaw_engine();
    else wait_engine_idle();
    reg_read(RegEngine, value);
    check(value[EngineReadback], $sformatf("%s: ENGINE 0x%02h, no read-back after the kept READ",
                                           where, value));
    reg_read(RegReadbackBase, value);
    check(value == action[31:0], $sformatf("%s: READBACK 0 0x%08h, expected 0x%08h", where, value,
                                           action[31:0]));
    reg_read(RegReadbackBase + 12'd4, value);
    check(value == action[63:32], $sformatf("%s: READBACK 1 0x%08h, expected 0x%08h", where, value,
                                            action[63:32]));
    read_status(value);
    check(value == 0, $sformatf("%s: STATUS 0x%02h after the kept pushes", where, value));
    reg_read(RegFifoFree, value);
    check(value == CmdFifoDepth, $sformatf("%s: FIFO_FREE %0d at the end", where, value));
    table_read(TableAction, index, 2, readback);
    check(readback[63:0] == action, $sformatf("%s: action %0d holds 0x%016h", where, index,
                                              readback[63:0]));
  endtask

  task automatic test_axi_status_clear();
    cay_axi_write_t q[$];
    logic [31:0] value;
    logic [63:0] action;
    int unsigned errors_before;

    set_knobs(0, 0, 0, 0, 1);
    wait_ready();
    for (int unsigned i = 0; i < 6; i++) push_write(q, TableAction, ActionBase + i, '0, ActionImageBits);
    stream(q);
    wait_engine_idle();

    for (int unsigned arrangement = 0; arrangement < 3; arrangement++) begin
      // Fill the FIFO under a drain and overflow it
      note($sformatf("overflow under a drain, channel arrangement %0d", arrangement));
      freeze_engine();
      q.delete();
      for (int unsigned i = 0; i <= CmdFifoDepth; i++) begin
        cay_axi_write_t d;
        d.addr = RegDataBase + 12'(4 * (i % 2));
        d.data = 32'hDEAD_0000 | 32'(i);
        q.push_back(d);
      end
      errors_before = write_slverr_count;
      stream_blind(q);
      wait_writes_idle();
      check(write_slverr_count - errors_before == 1,
            $sformatf("%0d of %0d pushes answered SLVERR, expected 1", write_slverr_count - errors_before,
                      q.size()));
      read_status(value);
      check(value == 32'h1, $sformatf("STATUS 0x%02h after the overflow", value));
      action = {32'hA5A5_0000 | 32'(arrangement), $urandom()};
      status_clear_then_pushes(arrangement, action, ActionBase + arrangement, 1'b1);
    end

    for (int unsigned arrangement = 0; arrangement < 3; arrangement++) begin
      note($sformatf("invalid command with the engine running, channel arrangement %0d", arrangement));
      reg_write(RegCmd, raw_cmd_word(5, TableAction, 0));
      wait_engine_idle();
      read_status(value);
      check(value == 32'h2, $sformatf("STATUS 0x%02h after an invalid opcode", value));
      action = {32'h5A5A_0000 | 32'(arrangement), $urandom()};
      status_clear_then_pushes(arrangement, action, ActionBase + 3 + arrangement, 1'b0);
    end
  endtask

  // Fill the FIFO one push per cycle under a drain and push past it
  task automatic fifo_fill(bit use_cmd);
    longint unsigned s;
    int unsigned push_ids[CmdFifoDepth+3];
    int unsigned read_ids[CmdFifoDepth+4];
    logic [31:0] value;
    logic [1:0] resp;
    string what = use_cmd ? "CMD" : "DATA";

    freeze_engine();
    reg_write(RegIrqEnable, 32'h1);
    reg_read(RegFifoFree, value);
    check(value == CmdFifoDepth, $sformatf("FIFO_FREE %0d under the drain before the pushes", value));
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h before the pushes", value));
    check(!irq, "irq_o high before the overflow");

    // Accept push i in cycle s + i, with FIFO_FREE and then STATUS read in every cycle
    s = cycle + 8;
    for (int unsigned i = 0; i < CmdFifoDepth + 3; i++) begin
      logic [31:0] data = use_cmd ? cmd_word(OpWrite, TableAction, ActionBase + i % ActionSpan, 1'b0)
                                  : 32'hF111_0000 | 32'(i);
      logic [11:0] addr = use_cmd ? RegCmd : RegDataBase + 12'(4 * (i % StagingWords));
      push_ids[i] = axi_push_at(s + i, addr, data);
    end
    for (int unsigned i = 0; i < CmdFifoDepth + 4; i++)
      read_ids[i] = axi_read_push((i <= CmdFifoDepth || i == CmdFifoDepth + 2) ? RegFifoFree :
                                  RegStatus, s + i);
    wait_writes_idle();
    wait_reads_idle();

    // Check against i entries, which push i and a read accepted beside it both see
    for (int unsigned i = 0; i < CmdFifoDepth + 3; i++) begin
      logic [1:0] expected = (i < CmdFifoDepth) ? RespOkay : RespSlverr;
      check(write_taken_cycle[push_ids[i]] == s + i,
            $sformatf("%s push %0d accepted in cycle %0d, meant for %0d", what, i,
                      write_taken_cycle[push_ids[i]], s + i));
      check(write_resp[push_ids[i]] == expected,
            $sformatf("%s push %0d answered %0d, expected %0d", what, i + 1, write_resp[push_ids[i]],
                      expected));
    end
    for (int unsigned i = 0; i < CmdFifoDepth + 4; i++) begin
      bit status = !(i <= CmdFifoDepth || i == CmdFifoDepth + 2);
      int unsigned expected = status ? 1 : (i < CmdFifoDepth ? CmdFifoDepth - i : 0);
      wait_read(read_ids[i], value, resp);
      check(read_taken_at[read_ids[i]] == s + i,
            $sformatf("read %0d accepted in cycle %0d, meant for %0d", i, read_taken_at[read_ids[i]],
                      s + i));
      check(value == expected && resp == RespOkay,
            $sformatf("%s read accepted with %s push %0d: 0x%02h (%0d), expected 0x%02h",
                      status ? "STATUS" : "FIFO_FREE", what, i + 1, value, resp, expected));
    end
    wait_cycles(4);
    check(irq, "irq_o low with overflow set and enabled");
    note($sformatf("%s: FIFO_FREE %0d down to 0 beside push 65, pushes 65 to %0d answered SLVERR",
                   what, CmdFifoDepth, CmdFifoDepth + 3));

    // Empty the FIFO with the clear and let the FLIP finish
    reg_write(RegStatus, 32'h1);
    reg_read(RegFifoFree, value);
    check(value == CmdFifoDepth, $sformatf("FIFO_FREE %0d after the clearing write", value));
    reg_write(RegIrqEnable, 32'h0);
    thaw_engine();
    read_status(value);
    check(value == 0, $sformatf("STATUS 0x%02h after the flushed %s pushes", value, what));
  endtask

  task automatic test_axi_fifo_full();
    set_knobs(0, 0, 0, 0, 1);
    wait_ready();
    note("DATA pushes into a FIFO held by a drain");
    fifo_fill(1'b0);
    note("CMD pushes into a FIFO held by a drain");
    fifo_fill(1'b1);
  endtask

  // Read a register in cycle offset of a write of it, both accepted at their cycles
  task automatic read_at_offset(logic [11:0] addr, logic [31:0] write_value, int offset,
                                output logic [31:0] read_value, output logic [1:0] write_answer);
    longint unsigned t = cycle + 6;
    longint unsigned read_at = longint'(t) + longint'(offset);
    int unsigned write_id;
    int unsigned read_id;
    logic [1:0] read_answer;
    write_id = axi_push_at(t, addr, write_value);
    read_id  = axi_read_push(addr, read_at);
    wait_read(read_id, read_value, read_answer);
    wait_write(write_id, write_answer);
    check(write_taken_cycle[write_id] == t && read_taken_at[read_id] == read_at,
          $sformatf("write accepted in cycle %0d and read in %0d, meant for %0d and %0d",
                    write_taken_cycle[write_id], read_taken_at[read_id], t, read_at));
    check(read_answer == RespOkay, $sformatf("read of 0x%03h answered %0d", addr, read_answer));
  endtask

  task automatic test_axi_read_after_write();
    logic [31:0] value;
    logic [1:0] resp;
    logic [1:0] read_answer;
    int unsigned ids[3];
    int unsigned read_id;

    set_knobs(0, 0, 0, 0, 1);
    wait_ready();

    // IRQ_ENABLE: a read one cycle ahead, beside, and one to three cycles behind the write
    for (int offset = -1; offset <= 3; offset++) begin
      logic [31:0] old_value = 32'(5'h0A + offset + 1);
      logic [31:0] new_value = 32'(5'h15 + offset + 1);
      logic [31:0] expected = (offset <= 0) ? old_value : new_value;
      reg_write(RegIrqEnable, old_value);
      read_at_offset(RegIrqEnable, new_value, offset, value, resp);
      note($sformatf("IRQ_ENABLE read %0d cycle(s) after its write: 0x%02h, old 0x%02h, new 0x%02h",
                     offset, value, old_value, new_value));
      check(value == expected && resp == RespOkay,
            $sformatf("IRQ_ENABLE read %0d cycle(s) after the write returned 0x%02h, expected 0x%02h",
                      offset, value, expected));
    end

    // STATUS: clear an invalid-command error with a read at each offset
    for (int offset = -1; offset <= 3; offset++) begin
      logic [31:0] expected = (offset <= 0) ? 32'h2 : 32'h0;
      reg_write(RegCmd, raw_cmd_word(6, TableAction, 0));
      wait_engine_idle();
      read_status(value);
      check(value == 32'h2, $sformatf("STATUS 0x%02h after an invalid opcode", value));
      read_at_offset(RegStatus, 32'h2, offset, value, resp);
      note($sformatf("STATUS read %0d cycle(s) after its clear: 0x%02h", offset, value));
      check(value == expected && resp == RespOkay,
            $sformatf("STATUS read %0d cycle(s) after the clear returned 0x%02h, expected 0x%02h",
                      offset, value, expected));
    end

    // Under BREADY low: a read once bvalid is seen returns the new value
    note("read once bvalid is seen under BREADY held low");
    reg_write(RegIrqEnable, 32'h3);
    hold_bready(60);
    @(posedge clk);
    ids[0] = axi_push(RegIrqEnable, 32'h4);
    while (!write_b_first.exists(ids[0])) @(posedge clk);
    read_id = axi_read_push(RegIrqEnable);
    wait_read(read_id, value, resp);
    check(value == 32'h4, $sformatf("IRQ_ENABLE 0x%02h read once bvalid was seen, expected 0x04", value));
    check(write_done == ids[0], "write response taken while BREADY was low");
    wait_writes_idle();

    // Two responses waiting hold the third write back, and a read sees only the first two
    note("third write behind two waiting responses");
    hold_bready(80);
    @(posedge clk);
    for (int unsigned i = 0; i < 3; i++) ids[i] = axi_push(RegIrqEnable, 32'(i + 5));
    wait_cycles(10);
    check(write_sent == ids[2] + 1, $sformatf("%0d of 3 writes accepted under BREADY low",
                                                write_sent - ids[0]));
    read_id = axi_read_push(RegIrqEnable);
    wait_read(read_id, value, resp);
    check(value == 32'h6, $sformatf("IRQ_ENABLE 0x%02h with the third write held, expected 0x06",
                                    value));
    while (!write_b_first.exists(ids[2])) @(posedge clk);
    read_id = axi_read_push(RegIrqEnable);
    wait_read(read_id, value, resp);
    check(value == 32'h7, $sformatf("IRQ_ENABLE 0x%02h once the third bvalid was seen, expected 0x07",
                                    value));
    wait_writes_idle();

    // Two read responses waiting delay a read beside a write, which then sees the write
    note("read beside a write behind two waiting read responses");
    hold_rready(30);
    @(posedge clk);
    void'(axi_read_push(RegId));
    void'(axi_read_push(RegId));
    wait_cycles(6);
    write_beside_read(cycle + 4, RegIrqEnable, 32'h9, RegIrqEnable, resp, value, read_answer);
    check(value == 32'h9 && read_answer == RespOkay,
          $sformatf("IRQ_ENABLE 0x%02h from a read delayed behind the write, expected 0x09", value));
    wait_reads_idle();
    reg_write(RegIrqEnable, 32'h0);
  endtask

  // Reset with transfers in every buffer, then the first accesses
  task automatic reset_mid_traffic(int unsigned scenario);
    logic [31:0] value;
    logic [1:0] resp;
    int unsigned write_id;
    int unsigned read_id;
    int unsigned engine_id;
    longint unsigned release_cycle;
    longint unsigned open_cycle;
    int unsigned lost_writes = write_lost_count;
    int unsigned lost_reads = read_lost_count;
    int unsigned expected_open = CountersEn ? RuleCount + 1 : 2;

    case (scenario)
      0: begin
        note("reset with B and R held and every buffer full");
        hold_bready(400);
        hold_rready(400);
        for (int unsigned i = 0; i < 8; i++) begin
          void'(axi_push(RegIrqEnable, 32'(i + 1)));
          void'(axi_read_push(RegIrqEnable));
        end
        wait_cycles(20);
        check(write_sent - write_done == 4 && read_sent - read_done == 4,
              $sformatf("%0d writes and %0d reads outstanding under held responses, expected 4 and 4",
                        write_sent - write_done, read_sent - read_done));
      end
      1: begin
        note("reset with AW taken ahead of its W");
        void'(axi_push_timed(RegIrqEnable, 32'h11, cycle + 2, cycle + 400));
        void'(axi_push_timed(RegStatus, 32'h0, cycle + 3, cycle + 400));
        wait_cycles(10);
        check(axi_aw_ahead_max >= 2, "two AW entries not taken ahead of their W");
      end
      2: begin
        note("reset with W taken ahead of its AW");
        void'(axi_push_timed(RegIrqEnable, 32'h12, cycle + 400, cycle + 2));
        void'(axi_push_timed(RegIrqEnable, 32'h13, cycle + 400, cycle + 3));
        wait_cycles(10);
        check(axi_w_ahead_max >= 2, "two W entries not taken ahead of their AW");
      end
      default: begin
        note("reset in random traffic");
        set_knobs(50, 30, 30, 30, 4);
        for (int unsigned i = 0; i < 40; i++) begin
          void'(axi_push(RegIrqEnable, $urandom()));
          void'(axi_read_push(random_read_reg()));
        end
        wait_cycles(20 + $urandom_range(7));
      end
    endcase

    // Assert reset between clock edges and release it after a clock edge
    #2;
    rst_n = 1'b0;
    reset_count++;
    sb_reset();
    hold_bready(0);
    hold_rready(0);
    set_knobs(0, 0, 0, 0, 1);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    release_cycle = cycle;

    // Offer a write, a read of it and an ENGINE read from the first cycle out of reset
    write_id = axi_push(RegIrqEnable, 32'h15);
    read_id = axi_read_push(RegIrqEnable);
    engine_id = axi_read_push(RegEngine);
    while (!key_ready) @(posedge clk);
    open_cycle = cycle;
    wait_write(write_id, resp);
    check(resp == RespOkay, $sformatf("first write after reset answered %0d", resp));
    wait_read(read_id, value, resp);
    check(value == 0 && resp == RespOkay,
          $sformatf("IRQ_ENABLE 0x%02h (%0d) read beside the first write, expected the reset value 0",
                    value, resp));
    wait_read(engine_id, value, resp);
    check(value == 32'h8 && resp == RespOkay, $sformatf("first ENGINE read 0x%08h (%0d), expected 0x8",
                                                       value, resp));
    check(write_taken_cycle[write_id] == open_cycle && read_taken_at[read_id] == open_cycle,
          $sformatf("first write accepted in cycle %0d and read in %0d, readies rose in %0d",
                    write_taken_cycle[write_id], read_taken_at[read_id], open_cycle));
    note($sformatf("readies rose %0d cycles after the first cycle out of reset (%0d expected)",
                   open_cycle - release_cycle, expected_open));
    check(open_cycle - release_cycle == expected_open,
          $sformatf("readies rose %0d cycles out of reset, expected %0d", open_cycle - release_cycle,
                    expected_open));
    reg_read(RegIrqEnable, value);
    check(value == 32'h15, $sformatf("IRQ_ENABLE 0x%02h after the first write", value));

    note($sformatf("%0d writes and %0d reads lost in the reset", write_lost_count - lost_writes,
                   read_lost_count - lost_reads));
    check(write_lost_count > lost_writes || read_lost_count > lost_reads,
          "no transfer was in flight at the reset");
    reg_read(RegStatus, value);
    check(value == 0, $sformatf("STATUS 0x%02h after the reset", value));
    reg_read(RegFifoFree, value);
    check(value == CmdFifoDepth, $sformatf("FIFO_FREE %0d after the reset", value));
  endtask

  // An access offered in the first open cycle only, known from the specification
  task automatic reset_exact_open();
    logic [31:0] value;
    logic [1:0] resp;
    int unsigned write_id;
    int unsigned read_id;
    longint unsigned release_cycle;
    int unsigned expected_open = CountersEn ? RuleCount + 1 : 2;

    note("access offered only in the first cycle after init done");
    #2;
    rst_n = 1'b0;
    reset_count++;
    sb_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    release_cycle = cycle;
    write_id = axi_push_at(release_cycle + expected_open, RegIrqEnable, 32'h1B);
    read_id = axi_read_push(RegEngine, release_cycle + expected_open);
    wait_write(write_id, resp);
    check(resp == RespOkay && write_taken_cycle[write_id] == release_cycle + expected_open,
          $sformatf("write offered in cycle %0d out of reset accepted %0d cycles out (%0d)",
                    expected_open, write_taken_cycle[write_id] - release_cycle, resp));
    wait_read(read_id, value, resp);
    check(value == 32'h8 && resp == RespOkay, $sformatf("ENGINE 0x%08h (%0d) in the first open cycle",
                                                       value, resp));
    reg_read(RegIrqEnable, value);
    check(value == 32'h1B, $sformatf("IRQ_ENABLE 0x%02h after the first write", value));
  endtask

  task automatic test_axi_reset();
    set_knobs(0, 0, 0, 0, 1);
    wait_ready();
    for (int unsigned scenario = 0; scenario < 4; scenario++) reset_mid_traffic(scenario);
    reset_exact_open();
    note($sformatf("%0d writes and %0d reads lost in resets, none answered after", write_lost_count,
                   read_lost_count));
  endtask

  task automatic run_axi_timing_test(string name);
    case (name)
      "axi_random": test_axi_random();
      "axi_throughput": test_axi_throughput();
      "axi_status_clear": test_axi_status_clear();
      "axi_fifo_full": test_axi_fifo_full();
      "axi_read_after_write": test_axi_read_after_write();
      "axi_reset": test_axi_reset();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
