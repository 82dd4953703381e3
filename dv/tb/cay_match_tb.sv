// Match array and resolve testbench

module cay_match_tb
  import cay_acl_pkg::*;
#(
    // The smallest build sets all three; only the counters concern this testbench
    parameter bit SrcTrieEn   = 1'b1,
    parameter bit PortRangeEn = 1'b1,
    parameter bit CountersEn  = 1'b1
);

  // Reference helpers take int indexes and use their low bits only
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned RingBits = 6;
  localparam int unsigned RingSize = 1 << RingBits;
  localparam int unsigned RuleValidReadAt = AtCompare + 2;
  localparam int unsigned DefaultReadAt = AtAction + 1;
  localparam int unsigned ActionReadAt = AtAction + 2;
  localparam int unsigned CounterReadAt = AtAction + 3;
  localparam int unsigned NodeCount = 40;
  localparam int unsigned FlowCount = 24;
  localparam int unsigned BusyCount = 4;
  localparam int unsigned PoolSize = 256;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned InitCycles = CountersEn ? RuleCount : 1;
  localparam logic [BankCount-1:0] AllBanks = '1;
  localparam int unsigned OperandBits = $bits(cay_search_key_t) + $bits(cay_label_pair_t) + 1;

  typedef logic [SlotDataBits-1:0] slot_data_t;
  typedef logic [OperandBits-1:0] operand_t;

  typedef enum int {
    ItemBubble,
    ItemKey,
    ItemSlot
  } item_kind_e;

  typedef enum int {
    ReadyAlways,
    ReadyRandom,
    ReadyBursts
  } ready_mode_e;

  typedef struct {
    item_kind_e           kind;
    logic                 epoch;
    logic [TagWidth-1:0]  tag;
    logic [BankCount-1:0] bank_mask;
    cay_rule_fields_t     fields;
    cay_label_t           src;
    cay_label_t           dst;
  } item_t;

  typedef struct {
    logic [TagWidth-1:0]       tag;
    logic                      hit;
    logic [RuleIndexWidth-1:0] rule;
    logic [ActionWidth-1:0]    action;
    logic                      epoch;
    int                        cycle0;
  } expect_t;

  typedef struct {
    int                      due;
    logic [CounterWidth-1:0] value;
    string                   what;
  } read_expect_t;

  typedef struct {
    cay_rule_fields_t value;
    cay_rule_fields_t care;
    cay_label_pair_t  label_value[2];
    cay_label_pair_t  label_care[2];
    bit               valid[2];
    bit               written;
  } rule_t;

  typedef struct {
    logic [LabelWidth-1:0] label;
    int                    len;
    int                    parent;
  } node_t;

  typedef struct {
    int               src_node;
    int               dst_node;
    cay_rule_fields_t fields;
  } flow_t;

  // Design under test
  logic                                clk;
  logic                                rst_ni;
  logic                                test_en = 1'b0;
  logic                                epoch = 1'b0;
  logic                                retire = 1'b0;
  cay_side_t                           side;
  cay_label_t                          src_label;
  cay_label_t                          dst_label;
  logic          [     RangeCount-1:0] src_range;
  logic          [     RangeCount-1:0] dst_range;
  logic                                slot_load;
  cay_slot_ctl_t                       slot_ctl;
  slot_data_t                          slot_data;
  logic                                array_rd_valid;
  logic          [  ArrayReadBits-1:0] array_rd_data;
  cay_match_t                          match;
  logic                                lookup;
  logic          [   BankIndexWidth:0] lookup_banks;
  logic                                result_valid;
  logic                                result_ready = 1'b0;
  cay_result_t                         result;
  logic                                resolve_rd_valid;
  logic          [ResolveReadBits-1:0] resolve_rd_data;
  logic                                init_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cay_tcam_array u_array (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en),
      .epoch_i       (epoch),
      .side_i        (side),
      .src_label_i   (src_label),
      .dst_label_i   (dst_label),
      .src_range_i   (src_range),
      .dst_range_i   (dst_range),
      .slot_load_i   (slot_load),
      .slot_ctl_i    (slot_ctl),
      .slot_data_i   (slot_data[ArraySlotBits-1:0]),
      .retire_i      (retire),
      .rd_valid_o    (array_rd_valid),
      .rd_data_o     (array_rd_data),
      .match_o       (match),
      .lookup_o      (lookup),
      .lookup_banks_o(lookup_banks)
  );

  cay_resolve #(
      .CountersEn(CountersEn)
  ) u_resolve (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en),
      .epoch_i       (epoch),
      .match_i       (match),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o      (result),
      .slot_load_i   (slot_load),
      .slot_ctl_i    (slot_ctl),
      .slot_data_i   (slot_data[ResolveSlotBits-1:0]),
      .retire_i      (retire),
      .rd_valid_o    (resolve_rd_valid),
      .rd_data_o     (resolve_rd_data),
      .init_done_o   (init_done)
  );

  // Counter preload through the memory's address scramble
  event                    counter_preload_go;
  int                      counter_preload_index;
  logic [CounterWidth-1:0] counter_preload_value;

  if (CountersEn) begin : gen_counter_preload
    always @(counter_preload_go) begin
      u_resolve.gen_counters.u_counters.u_memory.u_array.gen_flops.mem_q[counter_preload_index] =
          counter_preload_value ^ u_resolve.gen_counters.u_counters.u_memory.u_array.gen_flops
          .pattern(RuleIndexWidth'(counter_preload_index));
    end
  end

  // Operand registers of every bank
  operand_t [BankCount-1:0] operand;

  for (genvar b = 0; b < BankCount; b++) begin : gen_operand
    assign operand[b] = {
      u_array.gen_bank[b].u_bank.key_q,
      u_array.gen_bank[b].u_bank.cover_q,
      u_array.gen_bank[b].u_bank.epoch_q
    };
  end

  // Clock of the value and care flops of every entry
  for (genvar b = 0; b < BankCount; b++) begin : gen_field_bank
    for (genvar e = 0; e < BankEntries; e++) begin : gen_field_entry
      always @(posedge u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.field_clk) begin
        check_field_edge(b * BankEntries + e);
      end
    end
  end

  // Reference state
  rule_t                            rules         [RuleCount];
  logic          [ ActionWidth-1:0] actions       [RuleCount];
  bit                               action_known  [RuleCount];
  logic          [ ActionWidth-1:0] defaults      [        2];
  logic          [CounterWidth-1:0] counters      [RuleCount];
  node_t                            nodes         [NodeCount];
  flow_t                            flows         [FlowCount];
  int                               pool          [ PoolSize];
  int                               busy_rule     [BusyCount];
  int                               recent_hit    [        8];
  int                               recent_next;

  // Scheduling state
  item_t                            ring          [ RingSize];
  expect_t                          expected      [        $];
  read_expect_t                     reads         [        $];
  int                               cycle;
  int                               last_pop;
  int                               slot_until;
  bit                               head_seen;
  int                               errors;
  logic          [    TagWidth-1:0] next_tag;
  ready_mode_e                      ready_mode;
  int                               burst_left;

  // Plan for the current cycle
  event                             plan_ready;
  event                             cycle_done;
  bit                               plan_reset;
  item_t                            plan_item;
  bit                               plan_slot;
  cay_slot_ctl_t                    plan_ctl;
  slot_data_t                       plan_data;
  bit                               plan_retire;

  // Statistics
  int                               keys_sent;
  int                               results_seen;
  int                               hits_seen;
  int                               slots_sent;
  int                               reads_seen;
  int                               flips_done;
  int                               operand_loads;
  int                               operand_holds;
  int                               operand_idle;

  // Operands as the last edge left them, and the item the banks saw there
  operand_t                         operand_last  [BankCount];
  item_t                            operand_item;
  bit                               operand_armed;

  // Field writes sent to each rule and not yet seen on its field flops
  int                               field_due     [RuleCount];
  int                               field_edges;

  // Report an error and stop after too many
  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors >= ErrorLimit) begin
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endfunction

  // Fill a vector with random bits
  function automatic slot_data_t random_data();
    logic [StagingBits-1:0] data;
    for (int w = 0; w < StagingWords; w++) begin
      data[w*32+:32] = $urandom;
    end
    return data[SlotDataBits-1:0];
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  // Reference match, bit by bit on the labels
  function automatic bit label_bit_covered(int len, int bit_index);
    return (LabelWidth - 1 - bit_index) < len;
  endfunction

  function automatic bit rule_matches(int index, item_t it);
    int e;
    e = int'(it.epoch);
    if (!rules[index].valid[e]) return 1'b0;
    if (((it.fields ^ rules[index].value) & rules[index].care) != '0) return 1'b0;
    for (int b = 0; b < LabelWidth; b++) begin
      if (rules[index].label_care[e].src[b]) begin
        if (!label_bit_covered(int'(it.src.len), b)) return 1'b0;
        if (it.src.label[b] != rules[index].label_value[e].src[b]) return 1'b0;
      end
      if (rules[index].label_care[e].dst[b]) begin
        if (!label_bit_covered(int'(it.dst.len), b)) return 1'b0;
        if (it.dst.label[b] != rules[index].label_value[e].dst[b]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Lowest valid rule that the key matches in an enabled bank, or -1
  function automatic int reference_rule(item_t it);
    for (int i = 0; i < RuleCount; i++) begin
      if (it.bank_mask[i/BankEntries] && rule_matches(i, it)) return i;
    end
    return -1;
  endfunction

  function automatic expect_t model_key(item_t it);
    expect_t ex;
    int      rule;
    rule      = reference_rule(it);
    ex.tag    = it.tag;
    ex.epoch  = it.epoch;
    ex.hit    = (rule >= 0);
    ex.rule   = ex.hit ? RuleIndexWidth'(rule) : '0;
    ex.cycle0 = start_cycle();
    if (ex.hit) begin
      if (!action_known[ex.rule]) fail($sformatf("test hits rule %0d before its action", ex.rule));
      ex.action = actions[ex.rule];
      counters[ex.rule] = counters[ex.rule] + 1;
      recent_hit[recent_next%8] = int'(ex.rule);
      recent_next++;
    end else begin
      ex.action = defaults[it.epoch];
    end
    return ex;
  endfunction

  function automatic void expect_read(int due, logic [CounterWidth-1:0] value, string what);
    read_expect_t rd;
    rd.due   = due;
    rd.value = value;
    rd.what  = what;
    reads.push_back(rd);
  endfunction

  // Apply a slot to the reference in key order
  function automatic void model_slot(cay_slot_ctl_t ctl, slot_data_t data);
    int              index;
    int              e;
    int              start;
    cay_rule_write_t image;
    index = int'(ctl.index);
    e     = int'(ctl.epoch);
    start = start_cycle();
    image = data[RuleWriteBits-1:0];
    case (ctl.table_id)
      TableRule: begin
        rules[index].value          = image.value;
        rules[index].care           = image.care;
        rules[index].label_value[e] = image.label_value;
        rules[index].label_care[e]  = image.label_care;
        rules[index].valid[e]       = image.valid;
        rules[index].written        = 1'b1;
      end
      TableRuleValid: begin
        if (ctl.op == SlotWrite) begin
          rules[index].valid[e] = data[0];
        end else begin
          expect_read(start + int'(RuleValidReadAt), {
                      62'd0, rules[index].valid[1], rules[index].valid[0]}, "rule valid");
        end
      end
      TableAction: begin
        if (ctl.op == SlotWrite) begin
          actions[index]      = data[ActionWidth-1:0];
          action_known[index] = 1'b1;
        end else begin
          expect_read(start + int'(ActionReadAt), actions[index], "action");
        end
      end
      TableDefaultAction: begin
        if (ctl.op == SlotWrite) begin
          defaults[e] = data[ActionWidth-1:0];
        end else begin
          expect_read(start + int'(DefaultReadAt), defaults[e], "default action");
        end
      end
      TableCounter: begin
        expect_read(start + int'(CounterReadAt), counters[index], "counter");
        if (ctl.clear) counters[index] = '0;
      end
      default: fail("test issued a slot for another table");
    endcase
  endfunction

  function automatic void model_retire();
    int current;
    current = int'(epoch);
    for (int i = 0; i < RuleCount; i++) begin
      rules[i].valid[1-current]       = rules[i].valid[current];
      rules[i].label_value[1-current] = rules[i].label_value[current];
      rules[i].label_care[1-current]  = rules[i].label_care[current];
    end
    defaults[1-current] = defaults[current];
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < RuleCount; i++) begin
      rules[i].valid[0] = 1'b0;
      rules[i].valid[1] = 1'b0;
      counters[i]       = '0;
    end
    defaults[0] = '0;
    defaults[1] = '0;
  endfunction

  function automatic int old_outstanding();
    int count;
    count = 0;
    foreach (expected[i]) begin
      if (expected[i].epoch != epoch) count++;
    end
    return count;
  endfunction

  // Plan every item one cycle ahead of its cycle 0, as the engine loads the
  // slot registers in the cycle before the slot marker
  function automatic int start_cycle();
    return cycle + 1;
  endfunction

  function automatic bit slot_free();
    return start_cycle() > slot_until;
  endfunction

  function automatic bit credit();
    return expected.size() < ResultQueueDepth;
  endfunction

  // Pick the ready level for this cycle
  function automatic logic next_ready();
    case (ready_mode)
      ReadyAlways: return 1'b1;
      ReadyRandom: return $urandom_range(99) < 70;
      default: begin
        if (burst_left == 0) burst_left = 20 + int'($urandom_range(150));
        burst_left--;
        return burst_left < 40;
      end
    endcase
  endfunction

  function automatic item_t bubble();
    item_t it;
    it.kind      = ItemBubble;
    it.epoch     = epoch;
    it.tag       = TagWidth'($urandom);
    it.bank_mask = BankCount'($urandom);
    it.fields    = RuleFieldsWidth'({$urandom, $urandom, $urandom});
    it.src       = cay_label_t'(25'($urandom));
    it.dst       = cay_label_t'(25'($urandom));
    return it;
  endfunction

  // Operand image of a key, from the item and the label cover rule
  function automatic operand_t operand_image(item_t it);
    cay_search_key_t search;
    cay_label_pair_t covered;
    search.labels.src = it.src.label;
    search.labels.dst = it.dst.label;
    search.fields     = it.fields;
    for (int b = 0; b < LabelWidth; b++) begin
      covered.src[b] = label_bit_covered(int'(it.src.len), b);
      covered.dst[b] = label_bit_covered(int'(it.dst.len), b);
    end
    return {search, covered, it.epoch};
  endfunction

  // Count a clock edge of a rule's value and care flops against the field
  // writes sent to it. Edges while test_en forces every gate open are not
  // counted.
  function automatic void check_field_edge(int index);
    if (test_en) return;
    if (field_due[index] == 0) begin
      fail($sformatf("value and care flops of rule %0d clocked without a field write", index));
    end else begin
      field_due[index]--;
      field_edges++;
    end
  endfunction

  // Banks that the key's mask enables load its operands, and every other bank
  // holds its operands unchanged. Reset cycles are only sampled, because the
  // side inputs stay as they were.
  function automatic void check_operands();
    operand_t expected = operand_image(operand_item);

    for (int b = 0; b < BankCount; b++) begin
      if (operand_armed && rst_ni) begin
        if (operand_item.kind == ItemKey && operand_item.bank_mask[b]) begin
          operand_loads++;
          if (operand[b] != expected) begin
            fail($sformatf("bank %0d operands did not load the key with tag %h", b, operand_item.tag
                 ));
          end
        end else begin
          if (operand_item.kind == ItemKey) operand_holds++;
          else operand_idle++;
          if (operand[b] != operand_last[b] && operand_item.kind == ItemKey) begin
            fail($sformatf("bank %0d operands changed for a key whose mask leaves it off", b));
          end else if (operand[b] != operand_last[b]) begin
            fail($sformatf("bank %0d operands changed without a key", b));
          end
        end
      end
      operand_last[b] = operand[b];
    end
    operand_armed = 1'b1;
  endfunction

  // Check the outputs of the cycle just started
  function automatic void check_cycle();
    int                   appear;
    item_t                it;
    logic                 any_read;
    logic  [ReadBits-1:0] data;

    check_operands();

    // Everything quiet in reset
    if (!rst_ni) begin
      if (result_valid || init_done || array_rd_valid || resolve_rd_valid) begin
        fail("outputs active in reset");
      end
      return;
    end

    // Results appear at cycle 0 + Latency, or right after the previous pop
    if (!head_seen && expected.size() != 0) begin
      appear = expected[0].cycle0 + int'(Latency);
      if (last_pop + 1 > appear) appear = last_pop + 1;
      if (result_valid) begin
        if (cycle != appear) begin
          fail($sformatf(
               "result tag %h appeared in cycle %0d, expected %0d", expected[0].tag, cycle, appear
               ));
        end
        head_seen = 1'b1;
      end else if (cycle >= appear) begin
        fail($sformatf("result tag %h missing in cycle %0d", expected[0].tag, cycle));
        head_seen = 1'b1;
      end
    end else if (result_valid && expected.size() == 0) begin
      fail("result without a key");
    end

    // Read returns come in their fixed cycle, with zero data otherwise
    if (!array_rd_valid && array_rd_data != '0) fail("array read data not zero while idle");
    if (!resolve_rd_valid && resolve_rd_data != '0) fail("resolve read data not zero while idle");
    any_read = array_rd_valid | resolve_rd_valid;
    if (array_rd_valid && resolve_rd_valid) fail("two read returns in one cycle");
    data = ReadBits'(array_rd_data) | ReadBits'(resolve_rd_data);
    if (any_read) begin
      reads_seen++;
      if (reads.size() == 0) begin
        fail("read return without a read slot");
      end else begin
        if (reads[0].due != cycle) begin
          fail($sformatf(
               "%s read returned in cycle %0d, expected %0d", reads[0].what, cycle, reads[0].due));
        end
        if (data[CounterWidth-1:0] != reads[0].value || data[ReadBits-1:CounterWidth] != '0) begin
          fail($sformatf(
               "%s read returned %h, expected %h", reads[0].what, data[63:0], reads[0].value));
        end
        void'(reads.pop_front());
      end
    end else if (reads.size() != 0 && reads[0].due <= cycle) begin
      fail($sformatf("%s read return missing in cycle %0d", reads[0].what, cycle));
      void'(reads.pop_front());
    end

    // Lookup statistics in the operand cycle
    if (cycle >= int'(AtCompare)) begin
      it = ring[RingBits'(cycle-int'(AtCompare))];
      if (lookup != (it.kind == ItemKey)) fail("lookup flag wrong");
      if (it.kind == ItemKey && int'(lookup_banks) != $countones(it.bank_mask)) begin
        fail($sformatf("lookup banks %0d, expected %0d", lookup_banks, $countones(it.bank_mask)));
      end
      if (it.kind != ItemKey && lookup_banks != '0) fail("lookup banks without a key");
    end
  endfunction

  // Compare a popped result with the reference
  function automatic void check_pop();
    expect_t ex;
    if (expected.size() == 0) return;
    ex = expected.pop_front();
    results_seen++;
    if (ex.hit) hits_seen++;
    if (result.tag != ex.tag || result.hit != ex.hit || result.rule != ex.rule
        || result.action != ex.action || result.epoch != ex.epoch) begin
      fail($sformatf(
           "result tag %h hit %b rule %0d action %h epoch %b, expected tag %h hit %b rule %0d action %h epoch %b",
           result.tag,
           result.hit,
           result.rule,
           result.action,
           result.epoch,
           ex.tag,
           ex.hit,
           ex.rule,
           ex.action,
           ex.epoch
           ));
    end
    last_pop  = cycle;
    head_seen = 1'b0;
  endfunction

  // Apply the plan, finish the cycle and check the next one
  function automatic void apply_plan();
    item_t it;
    logic  ready;
    int    start;

    // Hold reset with nothing scheduled
    rst_ni = !plan_reset;
    if (plan_reset) begin
      field_due    = '{default: 0};
      result_ready = 1'b0;
      retire       = 1'b0;
      slot_load    = 1'b0;
      slot_ctl.op  = SlotIdle;
      plan_item    = bubble();
      plan_slot    = 1'b0;
      plan_retire  = 1'b0;
      return;
    end

    // Schedule cycle 0 of a key or slot marker for the next cycle
    start = start_cycle();
    it    = plan_slot ? bubble() : plan_item;
    if (plan_slot) it.kind = ItemSlot;
    it.epoch = epoch;
    if (it.kind == ItemKey) begin
      it.tag = next_tag;
      next_tag++;
      expected.push_back(model_key(it));
      keys_sent++;
    end
    ring[RingBits'(start)] = it;

    // Load the slot registers a cycle ahead of the marker and hold the op for
    // the hold time. Free cycles load random fields with an idle op.
    if (plan_slot) begin
      if (!slot_free()) fail("test granted a slot while one is in flight");
      slot_load  = 1'b1;
      slot_ctl   = plan_ctl;
      slot_data  = plan_data;
      slot_until = start + int'(SlotHoldCycles) - 1;
      if (plan_ctl.op == SlotWrite && plan_ctl.table_id == TableRule) begin
        field_due[plan_ctl.index[RuleIndexWidth-1:0]]++;
      end
      model_slot(plan_ctl, plan_data);
      slots_sent++;
    end else if (slot_free()) begin
      slot_load      = 1'b1;
      slot_data      = random_data();
      slot_ctl.op    = SlotIdle;
      slot_ctl.epoch = 1'($urandom);
      slot_ctl.clear = 1'($urandom);
      slot_ctl.index = CmdIndexWidth'($urandom);
    end else begin
      slot_load = 1'b0;
    end

    // Drive the assembly inputs of the key from 36 cycles back
    it = (cycle >= int'(AtAssembly)) ? ring[RingBits'(cycle-int'(AtAssembly))] : bubble();
    if (it.kind == ItemBubble) it = bubble();
    side.ctl.valid = (it.kind == ItemKey);
    side.ctl.slot  = (it.kind == ItemSlot);
    side.ctl.epoch = it.epoch;
    side.tag       = it.tag;
    side.bank_mask = it.bank_mask;
    side.src_port  = it.fields.src_port;
    side.dst_port  = it.fields.dst_port;
    side.next_hdr  = it.fields.next_hdr;
    side.tcp_flags = it.fields.tcp_flags;
    side.dscp      = it.fields.dscp;
    side.vrf       = it.fields.vrf;
    src_range      = it.fields.src_range;
    dst_range      = it.fields.dst_range;
    src_label      = it.src;
    dst_label      = it.dst;
    if (it.kind != ItemKey) begin
      src_label.len = LabelLenWidth'($urandom_range(LabelWidth));
      dst_label.len = LabelLenWidth'($urandom_range(LabelWidth));
    end
    operand_item    = it;

    // Retire and sink
    retire = plan_retire;
    if (plan_retire) model_retire();
    ready        = next_ready();
    result_ready = ready;
    if (result_valid && ready) check_pop();

    plan_item   = bubble();
    plan_slot   = 1'b0;
    plan_retire = 1'b0;
  endfunction

  // Run every cycle in one process, so that Verilator expands the checks once
  // instead of at every call site of next_cycle
  initial begin
    forever begin
      @(plan_ready);
      apply_plan();
      @(negedge clk);
      cycle++;
      check_cycle();
      ->cycle_done;
    end
  end

  task automatic next_cycle();
    ->plan_ready;
    @(cycle_done);
  endtask

  // Step helpers
  task automatic idle(int count);
    repeat (count) next_cycle();
  endtask

  task automatic send_key(item_t it);
    while (!credit()) next_cycle();
    plan_item      = it;
    plan_item.kind = ItemKey;
    next_cycle();
  endtask

  task automatic send_slot(cay_slot_op_e op, cay_table_e table_id, int index, logic slot_epoch,
                           logic clear, slot_data_t data);
    while (!slot_free()) next_cycle();
    plan_data         = data;
    plan_ctl.op       = op;
    plan_ctl.table_id = table_id;
    plan_ctl.index    = CmdIndexWidth'(index);
    plan_ctl.epoch    = slot_epoch;
    plan_ctl.clear    = clear;
    plan_slot         = 1'b1;
    next_cycle();
  endtask

  task automatic write_rule(int index, logic slot_epoch, cay_rule_fields_t value,
                            cay_rule_fields_t care, cay_label_pair_t label_value,
                            cay_label_pair_t label_care, logic valid);
    slot_data_t      data;
    cay_rule_write_t image;
    image.valid             = valid;
    image.label_care        = label_care;
    image.label_value       = label_value;
    image.care              = care;
    image.value             = value;
    data                    = random_data();
    data[RuleWriteBits-1:0] = image;
    send_slot(SlotWrite, TableRule, index, slot_epoch, 1'b0, data);
  endtask

  task automatic write_action(int index, logic [ActionWidth-1:0] action);
    slot_data_t data;
    data = random_data();
    data[ActionWidth-1:0] = action;
    send_slot(SlotWrite, TableAction, index, 1'($urandom), 1'b0, data);
  endtask

  task automatic write_default(logic slot_epoch, logic [ActionWidth-1:0] action);
    slot_data_t data;
    data = random_data();
    data[ActionWidth-1:0] = action;
    send_slot(SlotWrite, TableDefaultAction, 0, slot_epoch, 1'b0, data);
  endtask

  task automatic write_valid(int index, logic slot_epoch, logic valid);
    slot_data_t data;
    data = random_data();
    data[0] = valid;
    send_slot(SlotWrite, TableRuleValid, index, slot_epoch, 1'b0, data);
  endtask

  task automatic read_table(cay_table_e table_id, int index, logic slot_epoch, logic clear);
    send_slot(SlotRead, table_id, index, slot_epoch, clear, random_data());
  endtask

  // Wait for every key, read and slot to finish
  task automatic drain();
    int guard;
    guard = 0;
    while (expected.size() != 0 || reads.size() != 0 || !slot_free()) begin
      next_cycle();
      guard++;
      if (guard > 20000) begin
        fail("drain timed out");
        return;
      end
    end
  endtask

  // Flip the epoch, drain the old one and retire
  task automatic flip_and_retire();
    while (!slot_free()) next_cycle();
    epoch = !epoch;
    flips_done++;
    while (old_outstanding() != 0) next_cycle();
    plan_retire = 1'b1;
    next_cycle();
  endtask

  // Check a key against the intent of a directed case before sending it
  task automatic send_checked(item_t it, bit hit, int rule, string what);
    int found;
    it.epoch = epoch;
    found    = reference_rule(it);
    if (found != (hit ? rule : -1)) begin
      fail($sformatf("%s: reference gives rule %0d, case expects %0d", what, found, hit ? rule : -1
           ));
    end
    send_key(it);
  endtask

  // Reset mid-traffic and check the init sweep
  task automatic apply_reset();
    int waited;
    plan_reset = 1'b1;
    expected.delete();
    reads.delete();
    for (int i = 0; i < RingSize; i++) ring[i] = bubble();
    model_reset();
    epoch      = 1'b0;
    head_seen  = 1'b0;
    slot_until = cycle;
    repeat (ResetCycles) next_cycle();
    plan_reset = 1'b0;
    last_pop   = cycle;
    waited     = 0;
    while (!init_done) begin
      next_cycle();
      waited++;
      if (waited > int'(InitCycles) + 10) begin
        fail("init never finished");
        return;
      end
    end
    if (waited != int'(InitCycles)) begin
      fail($sformatf("init took %0d cycles, expected %0d", waited, InitCycles));
    end
    $display("[%0d] reset released, init done after %0d cycles", cycle, waited);
  endtask

  // Random stimulus
  function automatic void build_nodes();
    nodes[0].label  = '0;
    nodes[0].len    = 0;
    nodes[0].parent = 0;
    for (int k = 1; k < NodeCount; k++) begin
      int parent;
      int width;
      int id;

      do begin
        parent = $urandom_range(k - 1);
      end while (nodes[parent].len > LabelWidth - 3);
      width = LabelWidth - nodes[parent].len;
      if (width > 4) width = 4;
      width = 1 + $urandom_range(width - 1);
      id = ($urandom_range(2) == 0) ? 0 : $urandom_range((1 << width) - 1);
      nodes[k].parent = parent;
      nodes[k].len = nodes[parent].len + width;
      nodes[k].label  = nodes[parent].label
                      | (LabelWidth'(id) << (LabelWidth - nodes[parent].len - width));
    end
  endfunction

  function automatic int ancestor(int node);
    while (node != 0 && $urandom_range(3) == 0) node = nodes[node].parent;
    return node;
  endfunction

  function automatic cay_label_t node_label(int node);
    cay_label_t label;
    label.label = nodes[node].label;
    label.len   = LabelLenWidth'(nodes[node].len);
    return label;
  endfunction

  function automatic void build_flows();
    for (int f = 0; f < FlowCount; f++) begin
      flows[f].src_node         = $urandom_range(NodeCount - 1);
      flows[f].dst_node         = $urandom_range(NodeCount - 1);
      flows[f].fields           = RuleFieldsWidth'({$urandom, $urandom, $urandom});
      flows[f].fields.vrf       = VrfWidth'($urandom_range(3));
      flows[f].fields.next_hdr  = ($urandom_range(1) == 0) ? 8'd6 : 8'd17;
      flows[f].fields.tcp_flags = TcpFlagsWidth'($urandom_range(3));
    end
    for (int p = 0; p < PoolSize; p++) begin
      pool[p] = (p < 64) ? $urandom_range(BankEntries - 1) : $urandom_range(RuleCount - 1);
    end
  endfunction

  function automatic item_t key_from_flow(int f);
    item_t it;
    it        = bubble();
    it.kind   = ItemKey;
    it.fields = flows[f].fields;
    it.src    = node_label(ancestor(flows[f].src_node));
    it.dst    = node_label(ancestor(flows[f].dst_node));
    if ($urandom_range(9) == 0) it.fields.src_port = PortWidth'($urandom);
    if ($urandom_range(9) == 0) it.fields.dscp = DscpWidth'($urandom);
    if ($urandom_range(19) == 0) it.fields.vrf = VrfWidth'($urandom_range(3));
    it.bank_mask = ($urandom_range(9) < 7) ? AllBanks : BankCount'($urandom | $urandom);
    return it;
  endfunction

  function automatic logic [31:0] random_care(int width);
    int pick;
    pick = $urandom_range(19);
    if (pick < 9) return '0;
    if (pick < 18) return 32'((64'd1 << width) - 1);
    return $urandom & 32'((64'd1 << width) - 1);
  endfunction

  function automatic cay_label_pair_t label_care_of(int src_node, int dst_node);
    cay_label_pair_t care;
    care.src = ~({LabelWidth{1'b1}} >> nodes[src_node].len);
    care.dst = ~({LabelWidth{1'b1}} >> nodes[dst_node].len);
    return care;
  endfunction

  task automatic write_random_rule(int index, logic slot_epoch, logic valid);
    int               f;
    int               src_node;
    int               dst_node;
    cay_rule_fields_t care;
    cay_rule_fields_t value;
    cay_label_pair_t  label_value;
    f = $urandom_range(FlowCount - 1);
    src_node = ($urandom_range(9) == 0) ? $urandom_range(NodeCount - 1) :
        ancestor(flows[f].src_node);
    dst_node = ancestor(flows[f].dst_node);
    care.src_port = PortWidth'(random_care(PortWidth));
    care.dst_port = PortWidth'(random_care(PortWidth));
    care.src_range = RangeCount'(random_care(RangeCount));
    care.dst_range = RangeCount'(random_care(RangeCount));
    care.next_hdr = NextHdrWidth'(random_care(NextHdrWidth));
    care.tcp_flags = TcpFlagsWidth'(random_care(TcpFlagsWidth));
    care.dscp = DscpWidth'(random_care(DscpWidth));
    care.vrf = VrfWidth'(random_care(VrfWidth));
    value = flows[f].fields & care;
    if ($urandom_range(19) == 0) value = RuleFieldsWidth'({$urandom, $urandom, $urandom}) & care;
    label_value.src = nodes[src_node].label;
    label_value.dst = nodes[dst_node].label;
    write_rule(index, slot_epoch, value, care, label_value, label_care_of(src_node, dst_node),
               valid);
  endtask

  // One random slot, keeping every valid rule backed by a known action
  task automatic random_slot();
    int   pick;
    int   index;
    logic slot_epoch;
    pick       = $urandom_range(99);
    index      = pool[$urandom_range(PoolSize-1)];
    slot_epoch = ($urandom_range(4) == 0) ? epoch : !epoch;
    if (pick < 40) begin
      if (!action_known[index]) write_action(index, random64());
      else write_random_rule(index, slot_epoch, $urandom_range(4) != 0);
    end else if (pick < 50) begin
      if (!rules[index].written || !action_known[index]) write_action(index, random64());
      else write_valid(index, slot_epoch, 1'($urandom));
    end else if (pick < 58) begin
      read_table(TableRuleValid, $urandom_range(RuleCount - 1), 1'($urandom), 1'($urandom));
    end else if (pick < 66) begin
      write_action(index, random64());
    end else if (pick < 71) begin
      if (action_known[index]) read_table(TableAction, index, 1'($urandom), 1'b0);
      else write_action(index, random64());
    end else if (pick < 76) begin
      write_default(1'($urandom), random64());
    end else if (pick < 80 || !CountersEn) begin
      read_table(TableDefaultAction, 0, 1'($urandom), 1'b0);
    end else begin
      index = ($urandom_range(1) == 0) ? recent_hit[$urandom_range(7)] : index;
      read_table(TableCounter, index, 1'($urandom), 1'($urandom));
    end
  endtask

  task automatic random_phase(int cycles, int key_percent, int slot_percent);
    int    stop;
    int    f;
    item_t it;
    stop = cycle + cycles;
    while (cycle < stop) begin
      if (slot_free() && $urandom_range(19) == 0) begin
        epoch = !epoch;
        flips_done++;
        while (old_outstanding() != 0) begin
          if (credit() && $urandom_range(99) < key_percent) begin
            f              = $urandom_range(FlowCount - 1);
            plan_item      = key_from_flow(f);
            plan_item.kind = ItemKey;
          end
          next_cycle();
        end
        plan_retire = 1'b1;
      end else if (slot_free() && $urandom_range(99) < slot_percent) begin
        random_slot();
        continue;
      end
      if (credit() && $urandom_range(99) < key_percent) begin
        f = ($urandom_range(1) == 0) ? $urandom_range(BusyCount - 1) :
            $urandom_range(FlowCount - 1);
        it = key_from_flow(f);
        if (f < int'(BusyCount)) begin
          it.src       = node_label(flows[f].src_node);
          it.dst       = node_label(flows[f].dst_node);
          it.fields    = flows[f].fields;
          it.bank_mask = AllBanks;
        end
        plan_item      = it;
        plan_item.kind = ItemKey;
      end
      next_cycle();
      if (cycle % 5000 == 0) begin
        $display("[%0d] keys %0d results %0d hits %0d slots %0d reads %0d flips %0d", cycle,
                 keys_sent, results_seen, hits_seen, slots_sent, reads_seen, flips_done);
      end
    end
  endtask

  // Key on a flow with exact labels and fields
  function automatic item_t exact_key(int f);
    item_t it;
    it           = bubble();
    it.kind      = ItemKey;
    it.fields    = flows[f].fields;
    it.src       = node_label(flows[f].src_node);
    it.dst       = node_label(flows[f].dst_node);
    it.bank_mask = AllBanks;
    return it;
  endfunction

  // Directed cases
  task automatic case_labels();
    item_t           it;
    cay_label_pair_t value;
    cay_label_pair_t care;
    $display("[%0d] case: label qualification", cycle);
    write_action(10, 64'hA000_0000_0000_0010);
    write_action(20, 64'hA000_0000_0000_0020);
    write_action(30, 64'hA000_0000_0000_0030);

    // Rule 10 on destination 0100 (descendant of 01 extended by zeros)
    value.src = '0;
    value.dst = 20'b0100_0000_0000_0000_0000;
    care.src  = '0;
    care.dst  = 20'hF0000;
    write_rule(10, epoch, '0, '0, value, care, 1'b1);

    // Rule 20 on source 1 and destination 01
    value.src = 20'h80000;
    value.dst = 20'b0100_0000_0000_0000_0000;
    care.src  = 20'h80000;
    care.dst  = 20'hC0000;
    write_rule(20, epoch, '0, '0, value, care, 1'b1);

    it           = bubble();
    it.bank_mask = AllBanks;
    it.dst.label = 20'b0100_0000_0000_0000_0000;
    it.src.label = '0;
    it.src.len   = '0;
    it.dst.len   = 5'd2;
    send_checked(it, 1'b0, 0, "ancestor 01 against descendant 0100");
    it.dst.len = 5'd3;
    send_checked(it, 1'b0, 0, "ancestor 010 against descendant 0100");
    it.dst.len = 5'd4;
    send_checked(it, 1'b1, 10, "label 0100 itself");
    it.dst.len = 5'd9;
    send_checked(it, 1'b1, 10, "descendant 010000000");
    it.dst.len = LabelLenWidth'(LabelWidth);
    send_checked(it, 1'b1, 10, "full-length descendant");
    it.dst.label = 20'b0101_0000_0000_0000_0000;
    it.dst.len   = 5'd4;
    send_checked(it, 1'b0, 0, "sibling 0101");
    it.src.label = 20'h80000;
    it.src.len   = 5'd1;
    it.dst.label = 20'b0100_0000_0000_0000_0000;
    it.dst.len   = 5'd2;
    send_checked(it, 1'b1, 20, "source 1 and destination 01");
    it.src.label = 20'h00000;
    it.src.len   = 5'd1;
    send_checked(it, 1'b0, 0, "source 0 against rule on 1");
    it.src.label = 20'h80000;
    it.src.len   = 5'd0;
    send_checked(it, 1'b0, 0, "source bit beyond length 0");

    // Rule 30 matches the empty label with no label care
    write_rule(30, epoch, '0, '0, '0, '0, 1'b1);
    it.src.label = '0;
    it.src.len   = '0;
    it.dst.label = '0;
    it.dst.len   = '0;
    send_checked(it, 1'b1, 30, "empty labels, rule without label care");
    drain();

    // Leave no rule behind
    write_valid(10, epoch, 1'b0);
    write_valid(20, epoch, 1'b0);
    write_valid(30, epoch, 1'b0);
    drain();
  endtask

  task automatic case_priority();
    item_t it;
    int    order[4];
    $display("[%0d] case: priority across and inside banks", cycle);
    order = '{3 * 128 + 127, 9 * 128 + 0, 3 * 128 + 5, 15 * 128 + 127};
    foreach (order[i]) begin
      write_action(order[i], 64'hB000_0000_0000_0000 | 64'(order[i]));
      write_rule(order[i], epoch, flows[0].fields, '1, '0, '0, 1'b1);
    end
    it = exact_key(0);
    send_checked(it, 1'b1, 389, "lowest entry of bank 3");
    write_valid(389, epoch, 1'b0);
    send_checked(it, 1'b1, 511, "last entry of bank 3 over bank 9");
    it.bank_mask = AllBanks & ~(BankCount'(1) << 3);
    send_checked(it, 1'b1, 1152, "bank 3 disabled");
    it.bank_mask = AllBanks & ~(BankCount'(1) << 3) & ~(BankCount'(1) << 9);
    send_checked(it, 1'b1, 2047, "banks 3 and 9 disabled");
    it.bank_mask = '0;
    send_checked(it, 1'b0, 0, "no bank enabled");
    it.bank_mask = BankCount'(1) << 9;
    send_checked(it, 1'b1, 1152, "only bank 9");

    // Back to back keys with different answers
    for (int i = 0; i < 16; i++) begin
      it.bank_mask = BankCount'($urandom);
      send_key(it);
    end
    drain();
    foreach (order[i]) write_valid(order[i], epoch, 1'b0);
    drain();
  endtask

  task automatic case_epochs();
    item_t           key_x;
    item_t           key_y;
    cay_label_pair_t label_x;
    cay_label_pair_t label_y;
    cay_label_pair_t care;
    $display("[%0d] case: epochs, label halves and retire", cycle);
    write_action(700, 64'hC000_0000_0000_0700);
    write_default(!epoch, 64'hD000_0000_0000_0001);
    read_table(TableDefaultAction, 0, !epoch, 1'b0);
    read_table(TableDefaultAction, 0, epoch, 1'b0);

    label_x.src     = 20'hA0000;
    label_x.dst     = 20'h30000;
    label_y.src     = 20'hA8000;
    label_y.dst     = 20'h38000;
    care.src        = 20'hF8000;
    care.dst        = 20'hF8000;

    key_x           = exact_key(1);
    key_x.src.label = label_x.src;
    key_x.dst.label = label_x.dst;
    key_x.src.len   = 5'd5;
    key_x.dst.len   = 5'd5;
    key_y           = key_x;
    key_y.src.label = label_y.src;
    key_y.dst.label = label_y.dst;

    // New rule in the next epoch only
    write_rule(700, !epoch, flows[1].fields, '1, label_x, care, 1'b1);
    read_table(TableRuleValid, 700, epoch, 1'b0);
    send_checked(key_x, 1'b0, 0, "rule valid only in the next epoch");
    flip_and_retire();
    send_checked(key_x, 1'b1, 700, "rule after flip");
    read_table(TableRuleValid, 700, epoch, 1'b0);

    // Re-encode the next half while keys of the current epoch flow
    write_rule(700, !epoch, flows[1].fields, '1, label_y, care, 1'b1);
    send_checked(key_x, 1'b1, 700, "current half keeps label X");
    send_checked(key_y, 1'b0, 0, "current half rejects label Y");

    // Keys of both epochs in the pipeline together
    for (int i = 0; i < 40; i++) begin
      if (i == 20) begin
        while (!slot_free()) next_cycle();
        epoch = !epoch;
        flips_done++;
        next_cycle();
      end
      send_key((i % 2 == 0) ? key_x : key_y);
    end
    while (old_outstanding() != 0) next_cycle();
    plan_retire = 1'b1;
    next_cycle();
    send_checked(key_y, 1'b1, 700, "label Y after flip");
    send_checked(key_x, 1'b0, 0, "label X after flip");
    read_table(TableRuleValid, 700, !epoch, 1'b0);

    // A flip without writes keeps what the retire copied
    flip_and_retire();
    send_checked(key_y, 1'b1, 700, "label Y kept by the retire copy");
    send_checked(key_x, 1'b0, 0, "label X gone after the retire copy");
    read_table(TableRuleValid, 700, !epoch, 1'b0);

    // Delete by clearing the next half, then flip
    write_valid(700, !epoch, 1'b0);
    send_checked(key_y, 1'b1, 700, "delete not yet visible");
    flip_and_retire();
    send_checked(key_y, 1'b0, 0, "deleted after flip");
    read_table(TableRuleValid, 700, epoch, 1'b0);
    read_table(TableDefaultAction, 0, !epoch, 1'b0);
    drain();
  endtask

  task automatic case_counters();
    item_t key_r;
    item_t key_s;
    int    rule_r;
    int    rule_s;
    $display("[%0d] case: counters across the read-modify-write span", cycle);
    rule_r = 17 * 1 + 128 * 2;
    rule_s = 128 * 5 + 64;
    write_action(rule_r, 64'hE000_0000_0000_0001);
    write_action(rule_s, 64'hE000_0000_0000_0002);
    write_rule(rule_r, epoch, flows[2].fields, '1, '0, '0, 1'b1);
    write_rule(rule_s, epoch, flows[3].fields, '1, '0, '0, 1'b1);
    key_r = exact_key(2);
    key_s = exact_key(3);
    if (((flows[2].fields ^ flows[3].fields) == '0)) fail("flows 2 and 3 are equal");

    // Alternating and repeated hits back to back
    for (int i = 0; i < 30; i++) send_key((i % 3 == 1) ? key_s : key_r);
    read_table(TableCounter, rule_r, epoch, 1'b0);
    read_table(TableCounter, rule_s, epoch, 1'b0);
    drain();

    // Read-clear with keys at every distance on both sides
    for (int ahead = 1; ahead <= 6; ahead++) begin
      for (int behind = 1; behind <= 6; behind++) begin
        while (!slot_free()) next_cycle();
        send_key(key_r);
        idle(ahead - 1);
        read_table(TableCounter, rule_r, epoch, 1'b1);
        idle(behind - 1);
        send_key(key_r);
        send_key(key_s);
        send_key(key_r);
      end
    end
    drain();
    read_table(TableCounter, rule_r, epoch, 1'b0);
    read_table(TableCounter, rule_s, epoch, 1'b1);

    // Read-clear inside a stream of hits on the same rule
    for (int gap = 0; gap < 4; gap++) begin
      while (!slot_free()) next_cycle();
      repeat (8) send_key(key_r);
      read_table(TableCounter, rule_r, epoch, 1'b1);
      repeat (8) begin
        send_key(key_r);
        idle(gap);
      end
    end
    drain();
    read_table(TableCounter, rule_r, epoch, 1'b0);
    read_table(TableCounter, rule_s, epoch, 1'b0);
    drain();
    busy_rule[0] = rule_r;
    busy_rule[1] = rule_s;
  endtask

  // Set one counter behind the pipeline's back, with nothing in flight
  task automatic preload_counter(int index, logic [CounterWidth-1:0] value);
    drain();
    idle(4);
    counter_preload_index = index;
    counter_preload_value = value;
    ->counter_preload_go;
    counters[index] = value;
  endtask

  task automatic case_counter_carry();
    logic  [CounterWidth-1:0] starts [3];
    item_t                    key_r;
    int                       rule_r;
    $display("[%0d] case: counter carry into the high half", cycle);
    starts[0] = 64'h0000_0000_FFFF_FFFD;
    starts[1] = 64'h0000_0007_FFFF_FFFF;
    starts[2] = 64'hFFFF_FFFF_FFFF_FFFE;
    rule_r    = busy_rule[0];
    key_r     = exact_key(2);

    foreach (starts[s]) begin
      // Back-to-back hits across the carry
      preload_counter(rule_r, starts[s]);
      for (int i = 0; i < 4; i++) send_checked(key_r, 1'b1, rule_r, "carry, back to back");
      read_table(TableCounter, rule_r, epoch, 1'b0);

      // Hits one, two and three cycles apart, so that each forward path carries
      for (int gap = 1; gap <= 3; gap++) begin
        preload_counter(rule_r, starts[s]);
        for (int i = 0; i < 4; i++) begin
          send_checked(key_r, 1'b1, rule_r, "carry, spaced");
          idle(gap - 1);
        end
        read_table(TableCounter, rule_r, epoch, 1'b0);
      end

      // Read-clear right behind a carry, with hits behind it
      preload_counter(rule_r, starts[s]);
      for (int i = 0; i < 3; i++) send_checked(key_r, 1'b1, rule_r, "carry before a clear");
      read_table(TableCounter, rule_r, epoch, 1'b1);
      for (int i = 0; i < 3; i++) send_checked(key_r, 1'b1, rule_r, "hit after a clear");
      read_table(TableCounter, rule_r, epoch, 1'b0);
    end
    drain();
  endtask

  task automatic case_backpressure();
    item_t it;
    $display("[%0d] case: full queue under a stalled sink", cycle);
    ready_mode = ReadyBursts;
    for (int i = 0; i < 600; i++) begin
      it = exact_key(i % 4);
      if (credit()) send_key(it);
      else next_cycle();
    end
    ready_mode = ReadyAlways;
    drain();
  endtask

  // Counters read as zero after reset
  task automatic case_reset();
    item_t it;
    $display("[%0d] case: reset under traffic", cycle);
    ready_mode = ReadyRandom;
    for (int i = 0; i < 200; i++) begin
      it = exact_key(2);
      if (credit()) send_key(it);
      else next_cycle();
    end
    while (!slot_free()) next_cycle();
    apply_reset();

    // Use the table in the first cycle after init
    write_action(busy_rule[0], 64'hF000_0000_0000_0001);
    if (CountersEn) read_table(TableCounter, busy_rule[0], epoch, 1'b0);
    write_rule(busy_rule[0], epoch, flows[2].fields, '1, '0, '0, 1'b1);
    send_checked(exact_key(2), 1'b1, busy_rule[0], "first rule after reset");
    if (CountersEn) read_table(TableCounter, busy_rule[0], epoch, 1'b0);
    read_table(TableRuleValid, busy_rule[1], epoch, 1'b0);
    read_table(TableDefaultAction, 0, 1'b1, 1'b0);
    ready_mode = ReadyAlways;
    drain();
  endtask

  initial begin
    int seed;
    errors        = 0;
    cycle         = 0;
    last_pop      = 0;
    slot_until    = -1;
    head_seen     = 1'b0;
    next_tag      = '0;
    ready_mode    = ReadyAlways;
    burst_left    = 0;
    keys_sent     = 0;
    results_seen  = 0;
    hits_seen     = 0;
    slots_sent    = 0;
    reads_seen    = 0;
    flips_done    = 0;
    plan_reset    = 1'b0;
    rst_ni        = 1'b1;
    recent_next   = 0;
    recent_hit    = '{default: 0};
    operand_loads = 0;
    operand_holds = 0;
    operand_idle  = 0;
    operand_armed = 1'b0;
    field_due     = '{default: 0};
    field_edges   = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("match testbench, counters %0d", CountersEn);

    for (int i = 0; i < RuleCount; i++) begin
      rules[i].written = 1'b0;
      action_known[i]  = 1'b0;
      counters[i]      = '0;
    end
    model_reset();
    build_nodes();
    build_flows();
    for (int i = 0; i < RingSize; i++) ring[i] = bubble();
    for (int i = 0; i < int'(BusyCount); i++) busy_rule[i] = pool[i];
    plan_item   = bubble();
    plan_slot   = 1'b0;
    plan_retire = 1'b0;
    side        = '0;
    src_label   = '0;
    dst_label   = '0;
    src_range   = '0;
    dst_range   = '0;
    slot_load   = 1'b0;
    slot_ctl    = '0;
    slot_data   = '0;

    // Give reset a falling edge, because the entry flops get no clock while
    // their gates are closed and would otherwise keep their initial state
    #1 rst_ni = 1'b0;
    repeat (2) @(negedge clk);
    apply_reset();

    case_labels();
    case_priority();
    case_epochs();
    if (CountersEn) case_counters();
    if (CountersEn && $test$plusargs("counter_carry")) case_counter_carry();
    case_backpressure();

    // Random traffic with busy flows and updates
    $display("[%0d] random: fill and traffic, sink always ready", cycle);
    for (int b = 0; b < int'(BusyCount); b++) begin
      write_action(pool[b], random64());
      write_random_rule(pool[b], epoch, 1'b1);
      busy_rule[b] = pool[b];
    end
    random_phase(12000, 90, 80);
    $display("[%0d] random: sink with backpressure", cycle);
    ready_mode = ReadyRandom;
    random_phase(10000, 80, 60);
    $display("[%0d] random: clock gates forced open", cycle);
    test_en    = 1'b1;
    ready_mode = ReadyBursts;
    random_phase(6000, 90, 60);
    test_en    = 1'b0;
    ready_mode = ReadyAlways;
    drain();
    case_reset();
    $display("[%0d] random: after reset", cycle);
    ready_mode = ReadyRandom;
    random_phase(6000, 90, 70);
    ready_mode = ReadyAlways;
    drain();
    for (int b = 0; b < int'(BusyCount); b++) begin
      if (CountersEn) read_table(TableCounter, busy_rule[b], epoch, 1'b0);
    end
    drain();

    $display("[%0d] done: keys %0d results %0d hits %0d slots %0d reads %0d flips %0d", cycle,
             keys_sent, results_seen, hits_seen, slots_sent, reads_seen, flips_done);
    $display("[%0d] bank operands: %0d loads, %0d suppressed by the key's mask, %0d bubbles held",
             cycle, operand_loads, operand_holds, operand_idle);
    if (results_seen == 0 || hits_seen == 0) fail("no traffic reached the sink");
    $display("[%0d] value and care flops: %0d clock edges, each for a field write", cycle,
             field_edges);
    if (operand_loads == 0 || operand_holds == 0) fail("no key both loaded and skipped a bank");
    if (field_edges == 0 || flips_done == 0) fail("no field write or retire copy was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Stop a test that hangs. The test takes about 45,000 cycles.
  initial begin
    int limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 1_000_000;
    wait (cycle >= limit);
    $display("[%0d] ERROR: watchdog: test still running after %0d cycles", cycle, limit);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

  // verilator lint_on UNUSEDSIGNAL

endmodule
