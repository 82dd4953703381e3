// AXI4-Lite master and command path

typedef struct {
  int unsigned id;
  logic [AxiAddrWidth-1:0] addr;
  logic [AxiDataWidth-1:0] data;
} axi_item_t;

// Requests waiting for their channel
axi_item_t aw_items[$];
axi_item_t w_items[$];
axi_item_t ar_items[$];

// Writes and reads issued and answered, in order
int unsigned axi_write_issued = 0;
int unsigned axi_write_answered = 0;
int unsigned axi_read_issued = 0;
int unsigned axi_read_answered = 0;
logic [AxiRespWidth-1:0] axi_resp_of[int unsigned];
logic [AxiDataWidth-1:0] axi_read_data[int unsigned];
logic [AxiRespWidth-1:0] axi_read_resp[int unsigned];
bit axi_write_is_fifo[$];
logic [AxiAddrWidth-1:0] axi_write_addr[$];
int unsigned axi_posted_slverr = 0;
bit axi_posted_okay_only = 1'b1;
bit axi_want_resp[int unsigned];

// Handshake knobs
int unsigned axi_valid_gap_percent = 20;
int unsigned axi_bready_percent = 80;
int unsigned axi_rready_percent = 80;

// FIFO room, counted from the last FIFO_FREE read and every unanswered write
int unsigned fifo_issued = 0;
int unsigned fifo_answered = 0;
int unsigned fifo_known_free = CmdFifoDepth;
int unsigned fifo_known_base = 0;
longint unsigned fifo_free_reads = 0;

// Staging buffer as the engine holds it
logic [RegWidth-1:0] staged_word[StagingWords];
bit staged_known[StagingWords];
longint unsigned data_writes = 0;
longint unsigned data_writes_skipped = 0;
longint unsigned slot_commands = 0;

function automatic void fifo_room_reset();
  fifo_issued = 0;
  fifo_answered = 0;
  fifo_known_free = CmdFifoDepth;
  fifo_known_base = 0;
endfunction

function automatic void staged_forget();
  foreach (staged_known[k]) staged_known[k] = 1'b0;
endfunction

function automatic bit is_fifo_addr(logic [AxiAddrWidth-1:0] addr);
  return addr == RegCmd || (addr >= RegDataBase && addr < RegDataBase + 4 * StagingWords);
endfunction

// Queue a write and return its id
function automatic int unsigned axi_post(logic [AxiAddrWidth-1:0] addr,
                                         logic [AxiDataWidth-1:0] data);
  axi_item_t item;
  item.id   = axi_write_issued++;
  item.addr = addr;
  item.data = data;
  aw_items.push_back(item);
  w_items.push_back(item);
  axi_write_is_fifo.push_back(is_fifo_addr(addr));
  axi_write_addr.push_back(addr);
  if (is_fifo_addr(addr)) fifo_issued++;
  return item.id;
endfunction

function automatic int unsigned axi_read_post(logic [AxiAddrWidth-1:0] addr);
  axi_item_t item;
  item.id   = axi_read_issued++;
  item.addr = addr;
  item.data = '0;
  ar_items.push_back(item);
  return item.id;
endfunction

task automatic axi_write(input logic [AxiAddrWidth-1:0] addr, input logic [AxiDataWidth-1:0] data,
                         output logic [AxiRespWidth-1:0] resp);
  int unsigned id;
  id = axi_write_issued;
  axi_want_resp[id] = 1'b1;
  void'(axi_post(addr, data));
  while (axi_write_answered <= id) @(posedge clk);
  resp = axi_resp_of[id];
  axi_resp_of.delete(id);
  axi_want_resp.delete(id);
endtask

task automatic axi_read(input logic [AxiAddrWidth-1:0] addr, output logic [AxiDataWidth-1:0] data,
                        output logic [AxiRespWidth-1:0] resp);
  int unsigned id;
  id = axi_read_post(addr);
  while (axi_read_answered <= id) @(posedge clk);
  data = axi_read_data[id];
  resp = axi_read_resp[id];
  axi_read_data.delete(id);
  axi_read_resp.delete(id);
endtask

task automatic axi_wait_writes();
  while (axi_write_answered < axi_write_issued) @(posedge clk);
endtask

// Drive AW, W and AR from their queues with random gaps, each held until taken
always @(posedge clk or negedge rst_n) begin : axi_driver
  if (!rst_n) begin
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    aw_items.delete();
    w_items.delete();
    ar_items.delete();
    axi_write_answered = axi_write_issued;
    axi_read_answered  = axi_read_issued;
    axi_write_is_fifo.delete();
    axi_write_addr.delete();
  end else begin
    bit aw_taken;
    bit w_taken;
    bit ar_taken;
    aw_taken = awvalid && awready;
    w_taken  = wvalid && wready;
    ar_taken = arvalid && arready;
    if (aw_taken) void'(aw_items.pop_front());
    if (w_taken) void'(w_items.pop_front());
    if (ar_taken) void'(ar_items.pop_front());

    // Responses, in order
    if (bvalid && bready) begin
      int unsigned id;
      bit fifo;
      logic [AxiAddrWidth-1:0] addr;
      id   = axi_write_answered++;
      fifo = axi_write_is_fifo.size() ? axi_write_is_fifo.pop_front() : 1'b0;
      addr = axi_write_addr.size() ? axi_write_addr.pop_front() : '0;
      if (fifo) fifo_answered++;
      axi_resp_of[id] = bresp;
      if (!axi_want_resp.exists(id)) axi_resp_of.delete(id);
      if (bresp != RespOkay && !axi_want_resp.exists(id)) begin
        axi_posted_slverr++;
        if (axi_posted_okay_only)
          fail($sformatf("posted write %0d to 0x%03h answered %0d", id, addr, bresp));
      end
      if (id >= axi_write_issued) fail("write response with no write outstanding");
    end
    if (rvalid && rready) begin
      int unsigned id;
      id = axi_read_answered++;
      axi_read_data[id] = rdata;
      axi_read_resp[id] = rresp;
      if (id >= axi_read_issued) fail("read response with no read outstanding");
    end

    if ((awvalid && !aw_taken) || (aw_items.size() != 0 && $urandom_range(
            99
        ) >= axi_valid_gap_percent)) begin
      awvalid <= aw_items.size() != 0;
      awaddr  <= aw_items.size() != 0 ? aw_items[0].addr : '0;
    end else awvalid <= 1'b0;
    if ((wvalid && !w_taken) || (w_items.size() != 0 && $urandom_range(
            99
        ) >= axi_valid_gap_percent)) begin
      wvalid <= w_items.size() != 0;
      wdata  <= w_items.size() != 0 ? w_items[0].data : '0;
    end else wvalid <= 1'b0;
    if ((arvalid && !ar_taken) || (ar_items.size() != 0 && $urandom_range(
            99
        ) >= axi_valid_gap_percent)) begin
      arvalid <= ar_items.size() != 0;
      araddr  <= ar_items.size() != 0 ? ar_items[0].addr : '0;
    end else arvalid <= 1'b0;
    bready <= $urandom_range(99) < axi_bready_percent;
    rready <= $urandom_range(99) < axi_rready_percent;
  end
end

// Learn the FIFO's free places; writes not yet answered still count as used
task automatic fifo_refresh();
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned base;
  base = fifo_answered;
  axi_read(RegFifoFree, value, resp);
  fifo_free_reads++;
  check(resp == RespOkay && value <= CmdFifoDepth, $sformatf(
        "FIFO_FREE read %0d resp %0d", value, resp));
  fifo_known_free = value;
  fifo_known_base = base;
endtask

function automatic int fifo_room();
  return int'(fifo_known_free) - int'(fifo_issued - fifo_known_base);
endfunction

// Post a CMD or DATA write once the FIFO has room for it
task automatic fifo_push(logic [AxiAddrWidth-1:0] addr, logic [AxiDataWidth-1:0] data);
  while (fifo_room() <= 0) begin
    fifo_refresh();
    if (fifo_room() <= 0) wait_cycles(4);
  end
  void'(axi_post(addr, data));
endtask

task automatic cmd_data(int unsigned k, logic [RegWidth-1:0] value);
  fifo_push(RegDataBase + AxiAddrWidth'(4 * k), value);
  staged_word[k]  = value;
  staged_known[k] = 1'b1;
  data_writes++;
endtask

task automatic cmd_word(logic [RegWidth-1:0] word);
  cay_route_cmd_t command;
  command = cay_route_cmd_t'(word[$bits(cay_route_cmd_t)-1:0]);
  if (command.opcode inside {OpWriteBucket, OpWriteVrf, OpReadBucket, OpReadVrf}) slot_commands++;
  fifo_push(RegCmd, word);
endtask

function automatic logic [RegWidth-1:0] command_word(cay_route_op_e opcode, int unsigned level,
                                                     int unsigned index, int unsigned vrf = 0,
                                                     bit valid = 1'b0);
  cay_route_cmd_t command;
  command.opcode = opcode;
  command.valid = valid;
  command.level = LevelCodeWidth'(level - 1);
  command.vrf = VrfWidth'(vrf);
  command.index = BucketIndexWidth'(index);
  return RegWidth'(command);
endfunction

task automatic cmd_write_bucket(int unsigned level, int unsigned index);
  cmd_word(command_word(OpWriteBucket, level, index));
endtask

task automatic cmd_write_vrf(int unsigned vrf, bit valid, int unsigned level, int unsigned index);
  cmd_word(command_word(OpWriteVrf, valid ? level : 1, valid ? index : 0, vrf, valid));
endtask

task automatic cmd_read_bucket(int unsigned level, int unsigned index);
  cmd_word(command_word(OpReadBucket, level, index));
endtask

task automatic cmd_read_vrf(int unsigned vrf);
  cmd_word(command_word(OpReadVrf, 1, 0, vrf));
endtask

// Stage an image, skipping words that the buffer already holds
task automatic stage_image(int unsigned level, image_t image);
  int unsigned words;
  words = level_word_bits(level) / RegWidth;
  for (int unsigned k = 0; k < words; k++) begin
    if (staged_known[k] && staged_word[k] == image[RegWidth*k+:RegWidth]) begin
      data_writes_skipped++;
      continue;
    end
    cmd_data(k, image[RegWidth*k+:RegWidth]);
  end
endtask

task automatic write_bucket(int unsigned level, int unsigned index, image_t image);
  stage_image(level, image);
  cmd_write_bucket(level, index);
endtask

// Wait until every command has run and the engine is idle
task automatic engine_wait_idle(int unsigned limit = 20000);
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned polls;
  axi_wait_writes();
  polls = 0;
  forever begin
    axi_read(RegEngine, value, resp);
    if (!value[EngineBusyBit]) break;
    polls++;
    if (polls > limit) begin
      fail("ENGINE busy does not clear");
      break;
    end
  end
endtask

// Read back a bucket or VRF entry through READBACK
task automatic readback_wait();
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned polls;
  axi_wait_writes();
  polls = 0;
  forever begin
    axi_read(RegEngine, value, resp);
    if (value[EngineReadbackValidBit]) break;
    polls++;
    if (polls > 2000) begin
      fail("read-back valid does not rise");
      break;
    end
  end
endtask

task automatic read_bucket(input int unsigned level, input int unsigned index,
                           output image_t image);
  int unsigned ids[$];
  int unsigned words;
  cmd_read_bucket(level, index);
  readback_wait();
  words = UpperWordBits / RegWidth;
  for (int unsigned k = 0; k < words; k++)
    ids.push_back(axi_read_post(RegReadbackBase + AxiAddrWidth'(4 * k)));
  while (axi_read_answered <= ids[$]) @(posedge clk);
  image = '0;
  foreach (ids[k]) begin
    check(axi_read_resp[ids[k]] == RespOkay, $sformatf(
          "READBACK %0d resp %0d", k, axi_read_resp[ids[k]]));
    image[RegWidth*k+:RegWidth] = axi_read_data[ids[k]];
    axi_read_data.delete(ids[k]);
    axi_read_resp.delete(ids[k]);
  end
endtask

task automatic read_vrf(input int unsigned vrf, output logic [VrfEntryBits-1:0] entry);
  logic [31:0] value;
  logic [ 1:0] resp;
  cmd_read_vrf(vrf);
  readback_wait();
  axi_read(RegReadbackBase, value, resp);
  check(resp == RespOkay, "READBACK 0 response");
  check(value[31:VrfEntryBits] == '0, $sformatf("READBACK 0 above the VRF entry 0x%08h", value));
  entry = value[VrfEntryBits-1:0];
endtask
