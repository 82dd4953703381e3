// Table preload

  // Final tables of a first load, as the image model holds them
  cay_image_model preload_image;
  event preload_go;

  // Rule entries and trie words in the layout that the writes below take
  bit preload_rule_load[RuleCount];
  logic [1:0] preload_rule_valid[RuleCount];
  cay_rule_fields_t preload_rule_value[RuleCount];
  cay_rule_fields_t preload_rule_care[RuleCount];
  cay_label_pair_t [1:0] preload_label_value[RuleCount];
  cay_label_pair_t [1:0] preload_label_care[RuleCount];
  logic [TrieWordWidth-1:0] preload_stage_words[2][StageCount][int];

  // Gather the images in one pass, so that each entry and stage only copies its own
  function automatic void preload_gather();
    bit epoch = preload_image.epoch;
    for (int r = 0; r < int'(RuleCount); r++) begin
      preload_rule_load[r]   = preload_image.was_written(TableRule, r);
      preload_rule_valid[r]  = {2{preload_image.rule_valid[r][epoch]}};
      preload_rule_value[r]  = preload_image.rule_value[r];
      preload_rule_care[r]   = preload_image.rule_care[r];
      preload_label_value[r] = {2{preload_image.rule_label_value[r][epoch]}};
      preload_label_care[r]  = {2{preload_image.rule_label_care[r][epoch]}};
    end
    for (int d = 0; d < 2; d++) begin
      logic [TrieWordWidth-1:0] words[int] = preload_image.trie_word[d];
      for (int s = 0; s < int'(StageCount); s++) preload_stage_words[d][s].delete();
      foreach (words[index]) preload_stage_words[d][index>>StageAddrWidth][index] = words[index];
    end
  endfunction

  // Fail a load that a first load never makes, or one that leaves the two
  // epochs of a table apart, because the preload writes both alike
  function automatic void preload_check();
    bit e = preload_image.epoch;
    int unsigned apart = 0;
    if (preload_image.errors != 0)
      fail($sformatf("preload: %0d error(s) in the image model, the last: %s",
                     preload_image.errors, preload_image.last_error));
    if (preload_image.flips != 0) fail("preload: a FLIP is not part of a first load");
    if (preload_image.reads != preload_image.counter_clears)
      fail($sformatf("preload: %0d READ(s) other than a counter clear in a first load",
                     preload_image.reads - preload_image.counter_clears));
    foreach (preload_image.written[key])
      if ((key >> 16) == int'(TableRuleValid))
        fail($sformatf("preload: RULE_VALID write of index %0d in a first load", key & 16'hFFFF));

    // Compare the epochs
    for (int r = 0; r < int'(RuleCount); r++) begin
      if (preload_image.rule_valid[r][0] != preload_image.rule_valid[r][1] ||
          preload_image.rule_label_value[r][0] != preload_image.rule_label_value[r][1] ||
          preload_image.rule_label_care[r][0] != preload_image.rule_label_care[r][1])
        apart++;
    end
    if (preload_image.class_entry[0] != preload_image.class_entry[1]) apart++;
    if (preload_image.default_mask[0] != preload_image.default_mask[1]) apart++;
    if (preload_image.range[0] != preload_image.range[1]) apart++;
    if (preload_image.default_action[0] != preload_image.default_action[1]) apart++;
    for (int d = 0; d < 2; d++) if (preload_image.root[d][0] != preload_image.root[d][1]) apart++;
    if (apart != 0)
      fail($sformatf("preload: %0d table(s) or rule(s) differ between the epochs", apart));
  endfunction

  // Write the tables of the RTL only. The macro models and a synthesized
  // netlist have none of the hierarchy that the preload writes.
`ifdef CAY_USE_MACROS
  `define CAY_TB_NO_PRELOAD
`endif
`ifdef CAY_TB_NETLIST
  `define CAY_TB_NO_PRELOAD
`endif

`ifndef CAY_TB_NO_PRELOAD
  // Store words behind the array's address scramble
  `define CAY_TB_PRELOAD_SRAM(mem_path, image, index) \
    mem_path.gen_flops.mem_q[index] = (image) ^ mem_path.gen_flops.pattern(index);

  // Trie stages, results and root of one direction
  `define CAY_TB_PRELOAD_TRIE(trie_path, dir, root_table) \
    for (genvar s = 1; s < StageCount; s++) begin : gen_preload_stage \
      always @(preload_go) begin \
        automatic logic [TrieWordWidth-1:0] words[int] = preload_stage_words[dir][s]; \
        foreach (words[index]) begin \
          `CAY_TB_PRELOAD_SRAM(trie_path.gen_stage[s].u_stage.u_sram.u_array, words[index], \
                               StageAddrWidth'(index)) \
        end \
      end \
    end \
    always @(preload_go) begin \
      automatic cay_trie_result_t results[int] = preload_image.trie_result[dir]; \
      automatic cay_trie_root_t root = preload_image.root[dir][preload_image.epoch]; \
      foreach (results[index]) begin \
        `CAY_TB_PRELOAD_SRAM(trie_path.u_result.u_sram.u_array, results[index], \
                             ResultIndexWidth'(index)) \
      end \
      if (preload_image.was_written(root_table, 0)) begin \
        trie_path.u_root.root_q[0] = root; \
        trie_path.u_root.root_q[1] = root; \
        trie_path.u_root.key_root_q = root; \
      end \
    end

  if (SrcTrieEn) begin : gen_preload_src
    `CAY_TB_PRELOAD_TRIE(u_dut.gen_src_trie.u_src_trie, 0, TableSrcRoot)
  end

  begin : gen_preload_dst
    `CAY_TB_PRELOAD_TRIE(u_dut.u_dst_trie, 1, TableDstRoot)
  end

  // Rule entries, valid and labelled alike in both epochs. Rule r sits in bank r / BankEntries
  // at every size, and only the banks and entries of the build exist.
  for (genvar b = 0; b < Banks; b++) begin : gen_preload_bank
    for (genvar e = 0; e < BankRules; e++) begin : gen_preload_rule
      localparam int unsigned RuleIndex = b * BankEntries + e;

      always @(preload_go) begin
        if (preload_rule_load[RuleIndex]) begin
          u_dut.u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.valid_q =
              preload_rule_valid[RuleIndex];
          u_dut.u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.value_q =
              preload_rule_value[RuleIndex];
          u_dut.u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.care_q =
              preload_rule_care[RuleIndex];
          u_dut.u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.label_value_q =
              preload_label_value[RuleIndex];
          u_dut.u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.label_care_q =
              preload_label_care[RuleIndex];
        end
      end
    end
  end

  // Actions and both copies of the flop tables
  always @(preload_go) begin
    automatic bit epoch = preload_image.epoch;
    for (int r = 0; r < int'(RuleCount); r++) begin
      if (preload_image.was_written(TableAction, r)) begin
        `CAY_TB_PRELOAD_SRAM(u_dut.u_resolve.u_action.u_array, preload_image.action[r],
                             RuleIndexWidth'(r))
      end
    end
    for (int i = 0; i < int'(ClassCount); i++) begin
      if (preload_image.was_written(TableClass, i)) begin
        u_dut.u_frontend.class_q[0][i] = preload_image.class_entry[epoch][i];
        u_dut.u_frontend.class_q[1][i] = preload_image.class_entry[epoch][i];
      end
    end
    if (preload_image.was_written(TableDefaultMask, 0)) begin
      u_dut.u_frontend.default_mask_q[0] = preload_image.default_mask[epoch];
      u_dut.u_frontend.default_mask_q[1] = preload_image.default_mask[epoch];
    end
    if (preload_image.was_written(TableDefaultAction, 0)) begin
      u_dut.u_resolve.default_q[0] = preload_image.default_action[epoch];
      u_dut.u_resolve.default_q[1] = preload_image.default_action[epoch];
    end
  end

  if (PortRangeEn) begin : gen_preload_range
    always @(preload_go) begin
      automatic bit epoch = preload_image.epoch;
      for (int i = 0; i < int'(RangeCount); i++) begin
        if (preload_image.was_written(TableSrcRange, i)) begin
          u_dut.gen_range.u_range.range_q[0][0][i] = preload_image.range[epoch][0][i];
          u_dut.gen_range.u_range.range_q[0][1][i] = preload_image.range[epoch][0][i];
        end
        if (preload_image.was_written(TableDstRange, i)) begin
          u_dut.gen_range.u_range.range_q[1][0][i] = preload_image.range[epoch][1][i];
          u_dut.gen_range.u_range.range_q[1][1][i] = preload_image.range[epoch][1][i];
        end
      end
    end
  end

  `undef CAY_TB_PRELOAD_TRIE
  `undef CAY_TB_PRELOAD_SRAM
`endif

  // Read one table entry back and compare it with its preloaded image
  task automatic preload_compare(cay_table_e table_id, int unsigned index,
                                 logic [StagingBits-1:0] expected, int unsigned bits,
                                 ref int unsigned compared);
    logic [StagingBits-1:0] seen;
    logic [StagingBits-1:0] mask = (StagingBits'(1) << bits) - 1;
    table_read(table_id, index, (bits + 31) / 32, seen);
    compared++;
    check((seen & mask) === (expected & mask),
          $sformatf("preload read-back of table %0d index %0d differs in bits 0x%0h", table_id,
                    index, (seen ^ expected) & mask));
  endtask

  // Pick up to count indices of a table image, spread over its index range
  function automatic void preload_spread(int keys[$], int unsigned count, ref int picked[$]);
    picked.delete();
    if (keys.size() == 0) return;
    keys.sort();
    if (keys.size() <= count) begin
      picked = keys;
      return;
    end
    for (int unsigned k = 0; k < count; k++) picked.push_back(keys[k*(keys.size()-1)/(count-1)]);
  endfunction

  // Read a sample of every preloaded table through the window
  task automatic preload_readback();
    int keys[$];
    int picked[$];
    int unsigned compared = 0;
    int unsigned errors_before = error_count;
    bit e = preload_image.epoch;

    // Trie words, three per used stage, and results
    for (int d = (SrcTrieEn ? 0 : 1); d < 2; d++) begin
      cay_table_e trie_table = (d == 1) ? TableDstTrie : TableSrcTrie;
      cay_table_e result_table = (d == 1) ? TableDstResult : TableSrcResult;
      cay_table_e root_table = (d == 1) ? TableDstRoot : TableSrcRoot;
      logic [TrieWordWidth-1:0] words[int] = preload_image.trie_word[d];
      cay_trie_result_t results[int] = preload_image.trie_result[d];
      for (int s = 1; s < int'(StageCount); s++) begin
        keys.delete();
        foreach (words[i]) if ((i >> StageAddrWidth) == s) keys.push_back(i);
        preload_spread(keys, 3, picked);
        foreach (picked[k])
          preload_compare(trie_table, picked[k], StagingBits'(words[picked[k]]), TrieImageBits,
                          compared);
      end
      keys.delete();
      foreach (results[i]) keys.push_back(i);
      preload_spread(keys, 32, picked);
      foreach (picked[k])
        preload_compare(result_table, picked[k], StagingBits'(results[picked[k]]),
                        ResultImageBits, compared);
      if (preload_image.was_written(root_table, 0))
        preload_compare(root_table, 0, StagingBits'(preload_image.root[d][e]), RootImageBits,
                        compared);
    end

    // Valid bits of both epochs over the whole rule range, then actions
    for (int r = 0; r < int'(RuleCount); r += 43)
      preload_compare(TableRuleValid, r, StagingBits'({2{preload_image.rule_valid[r][e]}}), 2,
                      compared);
    keys.delete();
    for (int r = 0; r < int'(RuleCount); r++)
      if (preload_image.was_written(TableAction, r)) keys.push_back(r);
    preload_spread(keys, 32, picked);
    foreach (picked[k])
      preload_compare(TableAction, picked[k], StagingBits'(preload_image.action[picked[k]]),
                      ActionImageBits, compared);

    // Flop tables whole, the model holding their reset values where the load wrote nothing
    for (int i = 0; i < int'(ClassCount); i++)
      preload_compare(TableClass, i, StagingBits'(preload_image.class_entry[e][i]),
                      ClassImageBits, compared);
    preload_compare(TableDefaultMask, 0, StagingBits'(preload_image.default_mask[e]),
                    MaskImageBits, compared);
    preload_compare(TableDefaultAction, 0, StagingBits'(preload_image.default_action[e]),
                    ActionImageBits, compared);
    if (PortRangeEn) begin
      for (int i = 0; i < int'(RangeCount); i++) begin
        preload_compare(TableSrcRange, i, StagingBits'(preload_image.range[e][0][i]),
                        RangeImageBits, compared);
        preload_compare(TableDstRange, i, StagingBits'(preload_image.range[e][1][i]),
                        RangeImageBits, compared);
      end
    end
    note($sformatf("preload read-back: %0d entries compared, %0d differ", compared,
                   error_count - errors_before));
  endtask

  // Stage a first load in the host and write its final images straight into
  // the tables, then flip through the window so the host, the scoreboard and
  // the engine agree on the epoch
  task automatic preload_set(cay_rule_set set, output bit ok);
    string reason;
    cay_axi_write_t ahead[$];
    cay_axi_write_t behind[$];
    logic [31:0] engine;
`ifdef CAY_TB_NO_PRELOAD
    fail("preload needs the RTL with behavioural SRAM models");
    ok = 1'b0;
    return;
`endif
    ok = 1'b0;
    if (host.current_set.count() != 0 || host.current_epoch != 1'b0 || sb_epoch != 1'b0) begin
      fail("preload: the tables are not in their state after reset");
      return;
    end
    reg_read(RegEngine, engine);
    if (engine != 32'h8) begin
      fail($sformatf("preload: ENGINE 0x%08h, expected an idle block in epoch 0", engine));
      return;
    end
    ok = host.stage(set, reason);
    if (!ok) begin
      fail($sformatf("host rejected a set of %0d rules: %s", set.count(), reason));
      return;
    end
    host.emit_before_flip(ahead);
    host.emit_after_flip(behind);

    // Apply the load to the image model, its FLIP between the two queues, then
    // write every table between two clock edges
    preload_image = new(SrcTrieEn, PortRangeEn, CountersEn);
    preload_image.apply_all(ahead);
    preload_image.flip();
    preload_image.apply_all(behind);
    preload_check();
    preload_gather();
    note($sformatf("preload: %0d rules, %0d table writes (%0d slots)", set.count(),
                   preload_image.commands - preload_image.reads,
                   count_slots(ahead) + count_slots(behind)));
    @(negedge clk);
    ->preload_go;
    #1;

    // Check a sample through the window, then flip
    preload_readback();
    run_update(no_writes, no_writes, set);
    host.flipped();
  endtask

  // Serve every preload from one process. Verilator inlines a task at each
  // call, and the preload with its read-back and flip is large.
  cay_rule_set preload_request_set;
  bit preload_request_ok;
  event preload_request;
  event preload_served;

  initial
    forever begin
      @(preload_request);
      preload_set(preload_request_set, preload_request_ok);
      ->preload_served;
    end

  // First tables of a test, preloaded with +PRELOAD
  task automatic load_initial(cay_rule_set set, output bit ok);
    if ($test$plusargs("PRELOAD")) begin
      preload_request_set = set;
      ->preload_request;
      @(preload_served);
      ok = preload_request_ok;
    end else begin
      load_set(set, ok);
    end
  endtask
