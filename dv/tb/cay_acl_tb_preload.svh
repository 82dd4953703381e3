// Table preload

  // Preloaded images, decoded from the host's writes
  logic [TrieWordWidth-1:0] preload_src_trie[int];
  logic [TrieWordWidth-1:0] preload_dst_trie[int];
  logic [TrieResultBits-1:0] preload_src_result[int];
  logic [TrieResultBits-1:0] preload_dst_result[int];
  logic [TrieRootBits-1:0] preload_src_root[int];
  logic [TrieRootBits-1:0] preload_dst_root[int];
  cay_rule_write_t preload_rule[int];
  logic [ActionWidth-1:0] preload_action[int];
  cay_class_entry_t preload_class[int];
  logic [BankCount-1:0] preload_mask[int];
  cay_range_t preload_src_range[int];
  cay_range_t preload_dst_range[int];
  logic [ActionWidth-1:0] preload_default_action[int];
  event preload_go;
  int unsigned preload_written;

  function automatic void preload_clear();
    preload_src_trie.delete();
    preload_dst_trie.delete();
    preload_src_result.delete();
    preload_dst_result.delete();
    preload_src_root.delete();
    preload_dst_root.delete();
    preload_rule.delete();
    preload_action.delete();
    preload_class.delete();
    preload_mask.delete();
    preload_src_range.delete();
    preload_dst_range.delete();
    preload_default_action.delete();
  endfunction

  // Keep the final image of one WRITE
  function automatic void preload_store(cay_table_e table_id, int index,
                                        logic [StagingBits-1:0] staging);
    case (table_id)
      TableClass: preload_class[index] = staging[ClassImageBits-1:0];
      TableDefaultMask: preload_mask[index] = staging[MaskImageBits-1:0];
      TableSrcRange: preload_src_range[index] = staging[RangeImageBits-1:0];
      TableDstRange: preload_dst_range[index] = staging[RangeImageBits-1:0];
      TableDefaultAction: preload_default_action[index] = staging[ActionImageBits-1:0];
      TableSrcRoot: preload_src_root[index] = staging[RootImageBits-1:0];
      TableDstRoot: preload_dst_root[index] = staging[RootImageBits-1:0];
      TableSrcTrie: preload_src_trie[index] = staging[TrieImageBits-1:0];
      TableDstTrie: preload_dst_trie[index] = staging[TrieImageBits-1:0];
      TableSrcResult: preload_src_result[index] = staging[ResultImageBits-1:0];
      TableDstResult: preload_dst_result[index] = staging[ResultImageBits-1:0];
      TableRule: preload_rule[index] = staging[RuleImageBits-1:0];
      TableAction: preload_action[index] = staging[ActionImageBits-1:0];
      default: fail($sformatf("preload: WRITE of table %0d index %0d is not part of a first load",
                              table_id, index));
    endcase
    preload_written++;
  endfunction

  // Replay the DATA and CMD writes of a first load into final table images.
  // The retire writes behind the FLIP come last, so every trie word and result
  // keeps the image that is valid in both epochs.
  function automatic void preload_decode(cay_axi_write_t q[$]);
    logic [StagingBits-1:0] staging = '0;
    foreach (q[i]) begin
      if (q[i].addr >= RegDataBase && q[i].addr < RegDataBase + 12'(4 * StagingWords)) begin
        staging[32*((q[i].addr-RegDataBase)>>2)+:32] = q[i].data;
      end else if (q[i].addr == RegCmd) begin
        cay_cmd_reg_t c = cay_cmd_reg_t'(q[i].data);

        // Skip the counter clears, because init has cleared every counter
        if (c.opcode == OpRead && c.table_id == TableCounter && c.clear) continue;
        if (c.opcode != OpWrite) begin
          fail($sformatf("preload: command 0x%08h is not part of a first load", q[i].data));
          continue;
        end
        preload_store(cay_table_e'(c.table_id), int'(c.index), staging);
      end else begin
        fail($sformatf("preload: write to 0x%03h is not part of a first load", q[i].addr));
      end
    end
  endfunction

`ifndef CAY_USE_MACROS
  // Store words behind the array's address scramble
  `define CAY_TB_PRELOAD_SRAM(mem_path, image, index) \
    mem_path.gen_flops.mem_q[index] = (image) ^ mem_path.gen_flops.pattern(index);

  // Trie stages, results and root of one direction
  `define CAY_TB_PRELOAD_TRIE(trie_path, words, results, roots) \
    for (genvar s = 1; s < StageCount; s++) begin : gen_preload_stage \
      always @(preload_go) begin \
        foreach (words[index]) begin \
          if ((index >> StageAddrWidth) == s) begin \
            `CAY_TB_PRELOAD_SRAM(trie_path.gen_stage[s].u_stage.u_sram.u_array, words[index], \
                                 StageAddrWidth'(index)) \
          end \
        end \
      end \
    end \
    always @(preload_go) begin \
      foreach (results[index]) begin \
        `CAY_TB_PRELOAD_SRAM(trie_path.u_result.u_sram.u_array, results[index], \
                             ResultIndexWidth'(index)) \
      end \
      if (roots.exists(0)) begin \
        trie_path.u_root.root_q[0] = roots[0]; \
        trie_path.u_root.root_q[1] = roots[0]; \
        trie_path.u_root.key_root_q = roots[0]; \
      end \
    end

  if (SrcTrieEn) begin : gen_preload_src
    `CAY_TB_PRELOAD_TRIE(u_dut.gen_src_trie.u_src_trie, preload_src_trie, preload_src_result,
                         preload_src_root)
  end

  begin : gen_preload_dst
    `CAY_TB_PRELOAD_TRIE(u_dut.u_dst_trie, preload_dst_trie, preload_dst_result, preload_dst_root)
  end

  // Rule entries, valid and labelled alike in both epochs. Rule r sits in bank r / BankEntries
  // at every size, and only the banks and entries of the build exist.
  for (genvar b = 0; b < Banks; b++) begin : gen_preload_bank
    for (genvar e = 0; e < BankRules; e++) begin : gen_preload_rule
      localparam int unsigned RuleIndex = b * BankEntries + e;

      always @(preload_go) begin
        if (preload_rule.exists(RuleIndex)) begin
          automatic cay_rule_write_t w = preload_rule[RuleIndex];
          u_dut.u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.valid_q = {2{w.valid}};
          u_dut.u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.value_q = w.value;
          u_dut.u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.care_q = w.care;
          u_dut.u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.label_value_q = {
            2{w.label_value}
          };
          u_dut.u_array.gen_bank[b].u_bank.gen_entry[e].u_entry.label_care_q = {
            2{w.label_care}
          };
        end
      end
    end
  end

  // Actions and both copies of the flop tables
  always @(preload_go) begin
    foreach (preload_action[index]) begin
      `CAY_TB_PRELOAD_SRAM(u_dut.u_resolve.u_action.u_array, preload_action[index],
                           RuleIndexWidth'(index))
    end
    foreach (preload_class[index]) begin
      u_dut.u_frontend.class_q[0][index] = preload_class[index];
      u_dut.u_frontend.class_q[1][index] = preload_class[index];
    end
    if (preload_mask.exists(0)) begin
      u_dut.u_frontend.default_mask_q[0] = preload_mask[0];
      u_dut.u_frontend.default_mask_q[1] = preload_mask[0];
    end
    if (preload_default_action.exists(0)) begin
      u_dut.u_resolve.default_q[0] = preload_default_action[0];
      u_dut.u_resolve.default_q[1] = preload_default_action[0];
    end
  end

  if (PortRangeEn) begin : gen_preload_range
    always @(preload_go) begin
      foreach (preload_src_range[index]) begin
        u_dut.gen_range.u_range.range_q[0][0][index] = preload_src_range[index];
        u_dut.gen_range.u_range.range_q[0][1][index] = preload_src_range[index];
      end
      foreach (preload_dst_range[index]) begin
        u_dut.gen_range.u_range.range_q[1][0][index] = preload_dst_range[index];
        u_dut.gen_range.u_range.range_q[1][1][index] = preload_dst_range[index];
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

    // Trie words, three per used stage, and results
    for (int d = (SrcTrieEn ? 0 : 1); d < 2; d++) begin
      cay_table_e trie_table = (d == 1) ? TableDstTrie : TableSrcTrie;
      cay_table_e result_table = (d == 1) ? TableDstResult : TableSrcResult;
      logic [StagingBits-1:0] expected[int];
      for (int s = 1; s < int'(StageCount); s++) begin
        keys.delete();
        expected.delete();
        if (d == 1) foreach (preload_dst_trie[i]) expected[i] = StagingBits'(preload_dst_trie[i]);
        else foreach (preload_src_trie[i]) expected[i] = StagingBits'(preload_src_trie[i]);
        foreach (expected[i]) if ((i >> StageAddrWidth) == s) keys.push_back(i);
        preload_spread(keys, 3, picked);
        foreach (picked[k])
          preload_compare(trie_table, picked[k], expected[picked[k]], TrieImageBits, compared);
      end
      keys.delete();
      expected.delete();
      if (d == 1) foreach (preload_dst_result[i]) expected[i] = StagingBits'(preload_dst_result[i]);
      else foreach (preload_src_result[i]) expected[i] = StagingBits'(preload_src_result[i]);
      foreach (expected[i]) keys.push_back(i);
      preload_spread(keys, 32, picked);
      foreach (picked[k])
        preload_compare(result_table, picked[k], expected[picked[k]], ResultImageBits, compared);
      expected.delete();
      if (d == 1 && preload_dst_root.exists(0)) expected[0] = StagingBits'(preload_dst_root[0]);
      if (d == 0 && preload_src_root.exists(0)) expected[0] = StagingBits'(preload_src_root[0]);
      if (expected.exists(0))
        preload_compare((d == 1) ? TableDstRoot : TableSrcRoot, 0, expected[0], RootImageBits,
                        compared);
    end

    // Valid bits of both epochs over the whole rule range, then actions
    for (int r = 0; r < int'(RuleCount); r += 43) begin
      logic [1:0] valid = preload_rule.exists(r) ? {2{preload_rule[r].valid}} : 2'b00;
      preload_compare(TableRuleValid, r, StagingBits'(valid), 2, compared);
    end
    keys.delete();
    foreach (preload_action[i]) keys.push_back(i);
    preload_spread(keys, 32, picked);
    foreach (picked[k])
      preload_compare(TableAction, picked[k], StagingBits'(preload_action[picked[k]]),
                      ActionImageBits, compared);

    // Flop tables whole, with their reset values where the load wrote nothing
    for (int i = 0; i < int'(ClassCount); i++)
      preload_compare(TableClass, i, preload_class.exists(i) ? StagingBits'(preload_class[i]) : '0,
                      ClassImageBits, compared);
    preload_compare(TableDefaultMask, 0,
                    preload_mask.exists(0) ? StagingBits'(preload_mask[0]) : '1, MaskImageBits,
                    compared);
    preload_compare(TableDefaultAction, 0, preload_default_action.exists(0) ?
                    StagingBits'(preload_default_action[0]) : '0, ActionImageBits, compared);
    if (PortRangeEn) begin
      for (int i = 0; i < int'(RangeCount); i++) begin
        preload_compare(TableSrcRange, i, preload_src_range.exists(i) ?
                        StagingBits'(preload_src_range[i]) : '0, RangeImageBits, compared);
        preload_compare(TableDstRange, i, preload_dst_range.exists(i) ?
                        StagingBits'(preload_dst_range[i]) : '0, RangeImageBits, compared);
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
`ifdef CAY_USE_MACROS
    fail("preload needs the behavioural SRAM models, not the macro build");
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

    // Decode, then write every table between two clock edges
    preload_clear();
    preload_written = 0;
    preload_decode(ahead);
    preload_decode(behind);
    note($sformatf("preload: %0d rules, %0d table images from %0d writes (%0d slots)",
                   set.count(), preload_written, ahead.size() + behind.size(),
                   count_slots(ahead) + count_slots(behind)));
    @(negedge clk);
    ->preload_go;
    #1;

    // Check a sample through the window, then flip
    preload_readback();
    run_update(no_writes, no_writes, set);
    host.flipped();
  endtask

  // First tables of a test, preloaded with +PRELOAD
  task automatic load_initial(cay_rule_set set, output bit ok);
    if ($test$plusargs("PRELOAD")) preload_set(set, ok);
    else load_set(set, ok);
  endtask
