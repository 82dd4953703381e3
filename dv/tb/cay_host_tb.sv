// Host model and image test

module cay_host_tb;
  import cay_acl_pkg::*;
  import cay_tb_pkg::*;

  int unsigned failures = 0;
  int unsigned checks = 0;
  string cases_dir = "dv/tests/cases";

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("MISMATCH: %s", what);
    end
  endfunction

  function automatic logic [127:0] random_addr();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Wall clock in seconds
  string clock_file = "";

  function automatic real wall_seconds();
    int  fd;
    int  process_id = 0;
    int  fields = 0;
    real t = 0.0;

    // Name the clock file after this process, because two runs in one tree
    // would otherwise read each other's half-written file and take zero as the time
    if (clock_file == "") begin
      fd = $fopen("/proc/self/stat", "r");
      if (fd != 0) begin
        void'($fscanf(fd, "%d", process_id));
        $fclose(fd);
      end
      if (process_id <= 0) begin
        failures++;
        $display("CLOCK: no process id in /proc/self/stat");
      end
      clock_file = $sformatf("build/host/clock.%0d.txt", process_id);
    end

    // Read the time that date writes
    void'($system({"mkdir -p build/host && date +%s.%N > ", clock_file}));
    fd = $fopen(clock_file, "r");
    if (fd != 0) begin
      fields = $fscanf(fd, "%f", t);
      $fclose(fd);
    end
    if (fields != 1) begin
      failures++;
      $display("CLOCK: no time read from %s", clock_file);
    end
    return t;
  endfunction

  function automatic cay_prefix_t bits_prefix(string bits);
    logic [127:0] a = '0;
    for (int i = 0; i < bits.len(); i++) a[127-i] = (bits[i] == "1");
    return make_prefix(a, bits.len());
  endfunction

  function automatic string label_string(cay_label_t l);
    string s = "";
    for (int i = 0; i < int'(l.len); i++) s = {s, l.label[19-i] ? "1" : "0"};
    return (l.len == 0) ? "(empty)" : s;
  endfunction

  // Check the label tree
  function automatic void check_label_tree(cay_label_encoder enc, string what);
    int n = enc.pfx.size();
    foreach (enc.pfx[i]) begin
      int p = enc.parent[i];
      check(enc.label_len[i] >= 1, $sformatf(
            "%s: %s has an empty label", what, prefix_string(enc.pfx[i])));
      if (p >= 0) begin
        logic [19:0] span = enc.label_len[p] == 0 ? '0 : ~20'd0 << (20 - enc.label_len[p]);
        check(enc.label_len[i] > enc.label_len[p] && (enc.label[i] & span) == enc.label[p],
              $sformatf(
              "%s: label of %s does not extend its parent's", what, prefix_string(enc.pfx[i])));
      end
    end
    if (n > 400) return;
    foreach (enc.pfx[i]) begin
      foreach (enc.pfx[j]) begin
        logic [19:0] span;
        bit ancestor;
        if (i == j) continue;
        span = enc.label_len[i] == 0 ? '0 : ~20'd0 << (20 - enc.label_len[i]);
        ancestor = enc.pfx[i].len < enc.pfx[j].len && prefix_covers(enc.pfx[i], enc.pfx[j].addr);
        if (enc.label_len[i] < enc.label_len[j] && (enc.label[j] & span) == enc.label[i])
          check(ancestor, $sformatf(
                "%s: label of %s extends the label of %s, which does not contain it",
                what,
                prefix_string(
                    enc.pfx[j]
                ),
                prefix_string(
                    enc.pfx[i]
                )
                ));
        else if (ancestor)
          check(0, $sformatf(
                "%s: %s contains %s but its label is not a prefix",
                what,
                prefix_string(
                    enc.pfx[i]
                ),
                prefix_string(
                    enc.pfx[j]
                )
                ));
      end
    end
  endfunction

  // Encoder example
  task automatic test_paper_example();
    int fd;
    string line;
    string name;
    string bits;
    int expect_len[3];
    cay_prefix_t set[$];
    string names[$];

    $display("-- encoder: fourteen-prefix example");
    fd = $fopen({cases_dir, "/encoder_example.txt"}, "r");
    check(fd != 0, "encoder_example.txt not found");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "expect %d %d %d", expect_len[0], expect_len[1], expect_len[2]) == 3)
        continue;
      if ($sscanf(line, "%s %s", name, bits) == 2) begin
        names.push_back(name);
        set.push_back(bits_prefix(bits));
      end
    end
    $fclose(fd);
    check(set.size() == 14, $sformatf("read %0d prefixes, expected 14", set.size()));

    for (int s = 0; s < 3; s++) begin
      cay_label_encoder enc = new();
      string reason;
      bit ok = enc.encode(set, s, reason);
      check(ok, $sformatf("scheme %0d rejected the example: %s", s, reason));
      $display("   scheme %0d: maximum label length %0d (expected %0d)", s, enc.max_len,
               expect_len[s]);
      check(enc.max_len == expect_len[s], $sformatf(
            "scheme %0d maximum length %0d, expected %0d", s, enc.max_len, expect_len[s]));
      foreach (set[i]) begin
        cay_label_t l = enc.lookup(set[i]);
        $display("     %-4s %-8s %s", names[i], prefix_string(set[i]).substr(0, 0) == "" ? "" : "",
                 label_string(l));
      end
      check_label_tree(enc, $sformatf("example scheme %0d", s));
    end
  endtask

  // Label budget
  task automatic test_encoder_limits();
    cay_prefix_t chain[$];
    cay_prefix_t one[$];
    string reason;
    logic [127:0] base = 128'h2001_0db8_0000_0000_0000_0000_0000_0000;

    $display("-- encoder: label budget and empty labels");
    for (int n = 20; n <= 21; n++) begin
      chain.delete();
      for (int i = 0; i < n; i++)
      chain.push_back(make_prefix(base | (random_addr() >> 32), 33 + i));

      // Nest each in the one before
      for (int i = 1; i < n; i++) begin
        chain[i].addr = (chain[i-1].addr | (chain[i].addr & ~prefix_mask(chain[i-1].len))) &
            prefix_mask(chain[i].len);
      end
      for (int s = 0; s < 3; s++) begin
        cay_label_encoder enc = new();
        bit ok = enc.encode(chain, s, reason);
        if (n == 20) begin
          check(ok && enc.max_len == 20, $sformatf(
                "20 nested prefixes, scheme %0d: ok %0d length %0d (%s)", s, ok, enc.max_len, reason
                ));
        end else begin
          check(!ok, $sformatf("21 nested prefixes accepted by scheme %0d", s));
          $display("   21 nested, scheme %0d rejected: %s", s, reason);
        end
      end
    end

    // Single prefix and only child
    one.push_back(make_prefix(base, 32));
    for (int s = 0; s < 3; s++) begin
      cay_label_encoder enc = new();
      cay_label_t l;
      void'(enc.encode(one, s, reason));
      l = enc.lookup(one[0]);
      check(l.len >= 1, $sformatf("single prefix, scheme %0d: empty label", s));
    end
    one.push_back(make_prefix(base | 128'h0000_0000_0001 << 80, 48));
    for (int s = 0; s < 3; s++) begin
      cay_label_encoder enc = new();
      cay_label_t parent_label;
      cay_label_t child_label;
      void'(enc.encode(one, s, reason));
      parent_label = enc.lookup(one[0]);
      child_label  = enc.lookup(one[1]);
      check(child_label.len > parent_label.len, $sformatf(
            "only child, scheme %0d: length %0d not over its parent's %0d",
            s,
            child_label.len,
            parent_label.len
            ));
      check_label_tree(enc, $sformatf("only child scheme %0d", s));
    end
  endtask

  // Random prefix sets
  function automatic void random_prefixes(int unsigned count, ref cay_prefix_t set[$],
                                          input int unsigned max_nesting = 128,
                                          input int unsigned min_len = 1);
    bit seen[logic [135:0]];
    int unsigned nesting[$];
    set.delete();
    for (int i = 0; i < 6; i++) begin
      cay_prefix_t p = make_prefix(
          random_addr(), (min_len > 8 ? min_len : 8) + $urandom_range(0, 40)
      );
      if (!seen.exists(prefix_key(p))) begin
        seen[prefix_key(p)] = 1'b1;
        set.push_back(p);
        nesting.push_back(1);
      end
    end
    while (set.size() < count) begin
      int parent_index = $urandom_range(0, set.size() - 1);
      cay_prefix_t parent = set[parent_index];
      int unsigned len;
      cay_prefix_t p;
      bit nested;
      case ($urandom_range(
          0, 9
      ))
        0: len = $urandom_range(min_len, 128);
        1, 2: len = 8 * $urandom_range((min_len + 7) / 8, 16);
        default: len = parent.len + $urandom_range(1, 24);
      endcase
      if (len > 128) len = 128;
      nested =
          !($urandom_range(0, 9) == 0 || len <= parent.len || nesting[parent_index] >= max_nesting);
      if (!nested) p = make_prefix(random_addr(), len);
      else p = make_prefix(parent.addr | (random_addr() & ~prefix_mask(parent.len)), len);
      if (seen.exists(prefix_key(p))) continue;
      seen[prefix_key(p)] = 1'b1;
      set.push_back(p);
      nesting.push_back(nested ? nesting[parent_index] + 1 : 1);
    end
  endfunction

  // Plain longest-prefix match
  class lpm_table;
    bit present[logic [135:0]];
    int unsigned lengths[$];
    bit zero;

    function new(cay_prefix_t set[$], bit zero_referenced);
      bit seen_len[int unsigned];
      zero = zero_referenced;
      foreach (set[i]) begin
        present[prefix_key(set[i])] = 1'b1;
        if (!seen_len.exists(set[i].len)) begin
          seen_len[set[i].len] = 1'b1;
          lengths.push_back(set[i].len);
        end
      end
      lengths.rsort();
    endfunction

    function bit find(logic [127:0] addr, output cay_prefix_t best);
      foreach (lengths[k]) begin
        cay_prefix_t p = make_prefix(addr, lengths[k]);
        if (present.exists(prefix_key(p))) begin
          best = p;
          return 1'b1;
        end
      end
      best = make_prefix('0, 0);
      return zero;
    endfunction
  endclass

  // Probe addresses
  function automatic logic [127:0] probe_addr(cay_prefix_t p, int kind);
    logic [127:0] a = p.addr | (random_addr() & ~prefix_mask(p.len));
    case (kind)
      0: return a;
      1: return p.addr;
      2: if (p.len > 0) a[128-p.len] = !a[128-p.len];
      default: a = random_addr();
    endcase
    return a;
  endfunction

  // Check walks against plain match
  function automatic int unsigned check_walks(cay_image_model model, int dir, bit e,
                                              cay_prefix_t set[$], bit zero, cay_label_encoder enc,
                                              int unsigned per_prefix, string what);
    return check_probes(model, dir, e, set, set, zero, enc, per_prefix, what);
  endfunction

  function automatic int unsigned check_probes(
      cay_image_model model, int dir, bit e, cay_prefix_t set[$], cay_prefix_t probes[$], bit zero,
      cay_label_encoder enc, int unsigned per_prefix, string what);
    lpm_table matcher = new(set, zero);
    int unsigned bad = 0;
    foreach (probes[i]) begin
      for (int k = 0; k < int'(per_prefix); k++) begin
        logic [127:0] a = probe_addr(probes[i], k % 4);
        cay_prefix_t best;
        cay_label_t want = '0;
        cay_label_t got;
        if (matcher.find(a, best)) want = enc.lookup(best);
        got = model.walk(dir, a, e);
        checks++;
        if (got != want || model.walk_fault) begin
          bad++;
          if (bad <= 5)
            $display(
                "MISMATCH: %s dir %0d addr %032h: walk %s/%0d%s, match %s gives %s/%0d",
                what,
                dir,
                a,
                label_string(
                    got
                ),
                got.len,
                model.walk_fault ? {" fault ", model.walk_note} : "",
                prefix_string(
                    best
                ),
                label_string(
                    want
                ),
                want.len
            );
        end
      end
    end
    failures += bad;
    return bad;
  endfunction

  // Load prefixes and check walks
  task automatic load_and_walk(string what, cay_prefix_t set[$], bit zero, int scheme,
                               int unsigned per_prefix, bit print_stages, output bit ok);
    cay_host host = new(1, 1, 1);
    cay_image_model model = new(1, 1, 1);
    cay_rule_set rules = new();
    cay_axi_write_t q[$];
    string reason;
    real tc;
    real t0;
    real t1;

    host.scheme = scheme;
    rules.extra_prefixes[1] = set;
    if (zero) rules.extra_prefixes[1].push_back(make_prefix('0, 0));

    // Time the staging less one clock read. Each read starts a shell, which on
    // a loaded machine takes as long as staging a small set.
    tc = wall_seconds();
    t0 = wall_seconds();
    ok = host.stage(rules, reason);
    t1 = wall_seconds();
    check(ok, $sformatf("%s rejected: %s", what, reason));
    if (!ok) return;
    $display(
        "   %s: %0d prefixes, labels up to %0d bits, %0d node words, %0d leaf words, %0d leaf records, staged in %0.3f s",
        what, rules.extra_prefixes[1].size(), host.next_encoder[1].max_len,
        host.next_image[1].node_words, host.next_image[1].leaf_words,
        host.next_image[1].leaf_records, (t1 - t0) - (t0 - tc) > 0.0 ? (t1 - t0) - (t0 - tc) : 0.0);
    if (print_stages) $display("   %s: words per stage 1-15:%s", what, host.stage_usage(1, 1));

    host.emit_before_flip(q);
    model.apply_all(q);
    void'(check_walks(
        model, 1, 1, set, zero, host.next_encoder[1], per_prefix, {what, " before flip"}
    ));
    flip_and_retire(host, model);
    void'(check_walks(
        model, 1, 1, set, zero, host.cur_encoder[1], per_prefix, {what, " after flip"}
    ));
    void'(check_walks(model, 1, 0, set, zero, host.cur_encoder[1], 1, {what, " retired epoch"}));
    check_model(model, {what, ": "});
  endtask

  task automatic test_trie_random();
    $display("-- trie: random prefix sets against plain longest-prefix match");
    for (int round = 0; round < 12; round++) begin
      cay_prefix_t set[$];
      bit ok;
      random_prefixes(20 + 40 * round, set);
      load_and_walk($sformatf("random set %0d", round), set, round % 3 == 0, SchemeAdaptive, 8, 0,
                    ok);
    end
  endtask

  // Capacity shapes
  task automatic test_capacity();
    $display("-- trie: capacity shapes at 8,192 prefixes");
    for (int shape = 0; shape < 4; shape++) begin
      cay_shape_source source = new(shape);
      cay_prefix_t set[$];
      bit ok;
      while (set.size() < 8192) set.push_back(source.draw());
      load_and_walk(source.name(), set, 1'b0, SchemeAdaptive, 2, 1'b1, ok);
    end
  endtask

  // Apply one staged update to the images
  function automatic void commit(cay_host host, cay_image_model model);
    cay_axi_write_t q[$];
    host.emit_before_flip(q);
    model.apply_all(q);
    flip_and_retire(host, model);
  endfunction

  // Apply the flip and the retire writes of an update already written before the flip
  function automatic void flip_and_retire(cay_host host, cay_image_model model);
    cay_axi_write_t q[$];
    host.emit_flip(q);
    host.emit_after_flip(q);
    model.apply_all(q);
    host.flipped();
  endfunction

  // Fail on errors the image model found while applying writes
  function automatic void check_model(cay_image_model model, string what = "");
    check(model.errors == 0, $sformatf(
          "%s%0d image model errors, last: %s", what, model.errors, model.last_error));
  endfunction

  // Single-prefix deletes and adds near capacity
  task automatic test_churn(int shape, int unsigned changes);
    cay_host host = new(1, 1, 1);
    cay_image_model model = new(1, 1, 1);
    cay_shape_source source = new(shape);
    cay_rule_set set = new();
    cay_prefix_t live[$];
    cay_prefix_t earlier[$];
    cay_prefix_t gone[$];
    int unsigned committed = 0;
    int unsigned rejected = 0;
    int unsigned words = 0;
    int unsigned labels = 0;
    int unsigned why[string];
    string reason;
    real t0;

    $display("-- trie: %0d single-prefix changes at 8,192 prefixes, %s", changes, source.name());
    while (live.size() < 8192) live.push_back(source.draw());
    set.extra_prefixes[1] = live;
    check(host.stage(set, reason), {"churn load rejected: ", reason});
    if (!host.last_ok) return;
    commit(host, model);
    $display("   loaded, free words per stage 1-15:%s", host.stage_free(1, 0));
    t0 = wall_seconds();

    for (int unsigned n = 0; n < changes; n++) begin
      cay_rule_set next;
      cay_prefix_t changed;
      bit add = (live.size() < 8188) || (live.size() < 8192 && $urandom_range(0, 1));
      int pick = -1;

      // Let the simulator free the objects of the last change
      #1;
      next = host.current_set.clone();
      if (add) begin
        if (gone.size() != 0 && $urandom_range(0, 1)) begin
          pick = $urandom_range(0, gone.size() - 1);
          changed = gone[pick];
        end else begin
          changed = source.draw();
        end
        next.extra_prefixes[1].push_back(changed);
      end else begin
        int k = $urandom_range(0, live.size() - 1);
        changed = live[k];
        next.extra_prefixes[1].delete(k);
      end
      earlier = live;
      if (!host.stage(next, reason)) begin
        rejected++;
        if (!why.exists(reason)) begin
          why[reason] = 0;
          $display("   change %0d (%s %s) rejected: %s", n, text_if(add, "add", "delete"),
                   prefix_string(changed), reason);
        end
        why[reason]++;
        continue;
      end
      committed++;
      words += host.trie_words_written;
      labels += host.labels_changed;
      if (add) begin
        live.push_back(changed);
        if (pick >= 0) gone.delete(pick);
      end else begin
        live = next.extra_prefixes[1];
        gone.push_back(changed);
      end

      // Check the changed prefix and a sample in both epochs, then after the flip
      begin
        cay_axi_write_t q[$];
        cay_prefix_t sample[$];
        sample.push_back(changed);
        for (int k = 0; k < 40; k++) sample.push_back(live[$urandom_range(0, live.size()-1)]);
        host.emit_before_flip(q);
        model.apply_all(q);
        void'(check_probes(
            model,
            1,
            host.current_epoch,
            earlier,
            sample,
            1'b0,
            host.cur_encoder[1],
            2,
            $sformatf(
                "change %0d, current epoch", n)
        ));
        void'(check_probes(
            model,
            1,
            !host.current_epoch,
            live,
            sample,
            1'b0,
            host.next_encoder[1],
            2,
            $sformatf(
                "change %0d, next epoch", n)
        ));
        flip_and_retire(host, model);
        void'(check_probes(
            model,
            1,
            host.current_epoch,
            live,
            sample,
            1'b0,
            host.cur_encoder[1],
            2,
            $sformatf(
                "change %0d, after retire", n)
        ));
      end
    end

    // Check every prefix at the end
    void'(check_walks(
        model, 1, host.current_epoch, live, 1'b0, host.cur_encoder[1], 1, "after the changes"
    ));
    check_model(model);
    $display(
        "   %0d committed, %0d rejected, %0d prefixes at the end, %0.1f trie words and %0.1f labels written per change, %0.2f s per change",
        committed, rejected, live.size(), real'(words) / (committed + 1e-9),
        real'(labels) / (committed + 1e-9), (wall_seconds() - t0) / changes);
    foreach (why[r]) $display("   rejected %0d times: %s", why[r], r);
    $display("   free words per stage 1-15:%s", host.stage_free(1, 0));
  endtask

  // Image bit positions
  function automatic logic [1055:0] staged_image(cay_axi_write_t q[$], output logic [31:0] cmd);
    logic [1055:0] img = '0;
    cmd = '0;
    foreach (q[i]) begin
      if (q[i].addr >= 12'h100 && q[i].addr < 12'h184)
        img[32*((q[i].addr-12'h100)/4)+:32] = q[i].data;
      else if (q[i].addr == 12'h01c) cmd = q[i].data;
    end
    return img;
  endfunction

  task automatic test_packing();
    cay_host host = new(1, 1, 1);
    cay_rule_set rules = new();
    cay_raw_rule r = new();
    cay_axi_write_t q[$];
    string reason;
    logic [1055:0] img;
    logic [31:0] cmd;
    int rule_writes = 0;

    $display("-- packing: rule, class, range, result and node images");

    // One rule with every field
    r.src = make_prefix(128'h2001_0db8_0000_0000_0000_0000_0000_0000, 32);
    r.dst = make_prefix(128'hfd00_0000_0000_0000_0000_0000_0000_0000, 8);
    r.sport_lo = 16'd80;
    r.sport_hi = 16'd80;
    r.dport_lo = 16'd1000;
    r.dport_hi = 16'd2000;
    r.next_hdr_value = 8'd6;
    r.next_hdr_mask = 8'hff;
    r.tcp_flags_value = 8'h12;
    r.tcp_flags_mask = 8'h12;
    r.dscp_value = 6'h2e;
    r.dscp_mask = 6'h3f;
    r.vrf_value = 10'h155;
    r.vrf_mask = 10'h3ff;
    r.action = 64'h0123_4567_89ab_cdef;
    rules.rules[300] = r;
    rules.default_action = 64'hdead_beef_0000_0001;
    check(host.stage(rules, reason), {"packing set rejected: ", reason});
    host.emit_before_flip(q);

    // Decode writes by bit number
    begin
      cay_axi_write_t one[$];
      foreach (q[i]) begin
        one.push_back(q[i]);
        if (q[i].addr == 12'h01c) begin
          img = staged_image(one, cmd);
          if (cmd[2:0] == 3'd1 && cmd[8:4] == 5'd11) begin
            rule_writes++;
            check(cmd[31:16] == 16'd300, $sformatf("RULE index %0d", cmd[31:16]));
            check(img[240] == 1'b1, "RULE valid bit 240");
            check(img[9:0] == 10'h155 && img[89:80] == 10'h3ff, "RULE VRF value 9:0, care 89:80");
            check(img[15:10] == 6'h2e && img[95:90] == 6'h3f, "RULE DSCP value 15:10, care 95:90");
            check(img[23:16] == 8'h12 && img[103:96] == 8'h12, "RULE TCP flags 23:16, care 103:96");
            check(img[31:24] == 8'd6 && img[111:104] == 8'hff,
                  "RULE next header 31:24, care 111:104");
            check(img[79:64] == 16'd80 && img[159:144] == 16'hffff,
                  "RULE source port 79:64, care 159:144");
            check(img[63:48] == 16'd0 && img[143:128] == 16'h0000, "RULE destination port uncared");
            check(img[39:32] == 8'h01 && img[119:112] == 8'h01,
                  "RULE destination range slot 0 at bit 32, care 112");
            check(img[47:40] == 8'h00 && img[127:120] == 8'h00, "RULE source range vector uncared");
            check(img[239:220] == 20'h80000 && img[199:180] == 20'h00000,
                  "RULE source label care 239:220, value 199:180");
            check(img[219:200] == 20'h80000 && img[179:160] == 20'h00000,
                  "RULE destination label care 219:200, value 179:160");
            check(img[1055:241] == '0, "RULE image has bits above 240");
          end
          if (cmd[2:0] == 3'd1 && cmd[8:4] == 5'd3) begin
            check(cmd[31:16] == 16'd0 && img[15:0] == 16'd1000 && img[31:16] == 16'd2000,
                  "DST_RANGE 0 lo 15:0, hi 31:16");
          end
          if (cmd[2:0] == 3'd1 && cmd[8:4] == 5'd0 && cmd[31:16] == 16'd0) begin
            check(
                img[52] == 1'b1 && img[51:36] == 16'h0004 && img[35:28] == 8'hff && img[27:20] == 8'd6 &&
                  img[19:10] == 10'h3ff && img[9:0] == 10'h155,
                $sformatf("CLASS 0 image %014h", img[52:0]));
          end
          if (cmd[2:0] == 3'd1 && cmd[8:4] == 5'd1)
            check(img[15:0] == 16'h0000, "DEFAULT_MASK empty, the class entry covers the rule");
          if (cmd[2:0] == 3'd1 && cmd[8:4] == 5'd4)
            check(img[63:0] == 64'hdead_beef_0000_0001, "DEFAULT_ACTION");
          if (cmd[2:0] == 3'd1 && cmd[8:4] == 5'd13)
            check(cmd[31:16] == 16'd300 && img[63:0] == r.action, "ACTION 300");
          if (cmd[2:0] == 3'd1 && cmd[8:4] == 5'd10) begin
            check(img[51:50] == 2'b10 && img[49:45] == 5'd1 && img[44:25] == 20'h00000, $sformatf(
                  "DST_RESULT next-epoch half, image %013h", img[51:0]));
          end
          if (cmd[2:0] == 3'd1 && cmd[8:4] == 5'd6) begin
            check(img[1039] == 1'b1 && img[1038] == 1'b0, "DST_ROOT valid 1039, no /0");
            check(img[1017:1014] == 4'd0 && img[1013:1010] == 4'd0, "DST_ROOT depth and skip zero");
            check(img[2**8-2+8'hfd] == 1'b1, "DST_ROOT internal bit of fd00::/8");
            check(img[877:766] == '0, "DST_ROOT result base 0");
          end
          if (cmd[2:0] == 3'd2)
            check(cmd[3] == 1'b1 && cmd[8:4] == 5'd14 && cmd[31:16] == 16'd300,
                  "COUNTER READ with clear");
          one.delete();
        end
      end
    end
    check(rule_writes == 1, $sformatf("%0d RULE writes, expected 1", rule_writes));

    // Skip node of 2001:db8:1::/48 and 2001:db8:1:2::/64
    begin
      cay_trie_builder b = new();
      cay_trie_image ti;
      bit none_busy[int];
      cay_prefix_t set[$];
      cay_trie_node_t n;
      logic [1023:0] w;
      set.push_back(make_prefix(128'h2001_0db8_0001_0000_0000_0000_0000_0000, 48));
      set.push_back(make_prefix(128'h2001_0db8_0001_0002_0000_0000_0000_0000, 64));
      check(b.build(set, 0, none_busy, none_busy, ti), {"skip set rejected: ", b.reason});
      check(ti.word.size() == 2, $sformatf(
            "skip set uses %0d words, expected a node and a leaf word", ti.word.size()));
      foreach (ti.word[k]) begin
        w = ti.word_with_valid(k, 2'b01);
        if (w[1023] != 1'b0) begin
          check(
              w[1023] == 1'b1 && w[142] == 1'b1 && w[143] == 1'b0 && w[141:134] == 8'd64 &&
                w[119:0] == 120'h010db8000100020000000000000000,
              $sformatf("leaf record 0 of 2001:db8:1:2::/64: %036h", w[143:0]));
          continue;
        end
        check(k / 1024 == 1, "skip node in stage 1");
        check(w[1019:1018] == 2'b01, "node valid 1019:1018");
        check(w[1017:1014] == 4'd5 && w[1013:1010] == 4'd4, $sformatf(
              "node depth %0d skip %0d, expected 5 and 4", w[1017:1014], w[1013:1010]));
        check(
            w[953:946] == 8'h00 && w[961:954] == 8'hb8 && w[969:962] == 8'h0d && w[977:970] == 8'h01,
            "skip bytes: byte depth-1-i at 8i+953:8i+946");
        check(w[2**8-2+8'h01] == 1'b1, "/48 in the length-8 group of the depth-5 node");
        check(w[510+8'h01] == 1'b1, "external bit of byte 1 at 511");
        n = w;
        check(n.chunk[0].stage > 1 && n.chunk[0].kind == ChildLeaf,
              "chunk 0 leaf in a later stage");
        check(w[894:878] == n.chunk[0] && w[894:890] == {n.chunk[0].stage, 1'b1},
              "chunk 0 at 894:878");
      end
      check(
          ti.root.node.external[8'h20] == 1'b1 && ti.root.node.chunk[0].stage == 1 &&
            ti.root.node.chunk[0].kind == ChildNode,
          "root child 0x20 is a node in stage 1");
    end
  endtask

  // Keys from the rules
  function automatic cay_key_t key_for(cay_rule_set set);
    cay_key_t k;
    int tries = 0;
    int i;
    cay_raw_rule r;
    k.tag = 16'($urandom);
    k.vrf = 10'($urandom);
    k.src_addr = random_addr();
    k.dst_addr = random_addr();
    k.next_hdr = 8'($urandom);
    k.src_port = 16'($urandom);
    k.dst_port = 16'($urandom);
    k.tcp_flags = 8'($urandom);
    k.dscp = 6'($urandom);
    if ($urandom_range(0, 9) == 0) return k;
    do begin
      i = $urandom_range(0, RuleCount - 1);
      tries++;
    end while (!set.has(
        i
    ) && tries < 200);
    if (!set.has(i)) return k;
    r = set.rules[i];
    k.src_addr = r.src.addr | (k.src_addr & ~prefix_mask(r.src.len));
    k.dst_addr = r.dst.addr | (k.dst_addr & ~prefix_mask(r.dst.len));
    if (r.sport_lo <= r.sport_hi) k.src_port = 16'($urandom_range(r.sport_lo, r.sport_hi));
    if (r.dport_lo <= r.dport_hi) k.dst_port = 16'($urandom_range(r.dport_lo, r.dport_hi));
    k.next_hdr = (r.next_hdr_value & r.next_hdr_mask) | (k.next_hdr & ~r.next_hdr_mask);
    k.tcp_flags = (r.tcp_flags_value & r.tcp_flags_mask) | (k.tcp_flags & ~r.tcp_flags_mask);
    k.dscp = (r.dscp_value & r.dscp_mask) | (k.dscp & ~r.dscp_mask);
    k.vrf = (r.vrf_value & r.vrf_mask) | (k.vrf & ~r.vrf_mask);
    if ($urandom_range(0, 3) == 0) begin
      int unsigned flip = $urandom_range(0, 127);
      k.dst_addr[flip] = !k.dst_addr[flip];
    end
    return k;
  endfunction

  // Random rule from a pool
  function automatic cay_raw_rule random_rule(cay_prefix_t pool[$], bit src_en, bit range_en);
    cay_raw_rule r = new();
    bit [15:0] bounds[8][2] = '{
        '{0, 1023},
        '{1024, 65535},
        '{80, 80},
        '{443, 443},
        '{1000, 2000},
        '{0, 0},
        '{65535, 65535},
        '{5000, 5100}
    };
    int k;
    if (src_en && $urandom_range(0, 2) != 0) r.src = pool[$urandom_range(0, pool.size()-1)];
    if ($urandom_range(0, 5) != 0) r.dst = pool[$urandom_range(0, pool.size()-1)];
    k = $urandom_range(0, range_en ? 9 : 6);
    if (k < 8 && (range_en || k == 0 || k == 2 || k == 3 || k == 5 || k == 6)) begin
      r.dport_lo = bounds[k][0];
      r.dport_hi = bounds[k][1];
    end
    k = $urandom_range(0, range_en ? 12 : 6);
    if (k < 8 && (range_en || k == 0 || k == 2 || k == 3 || k == 5 || k == 6)) begin
      r.sport_lo = bounds[k][0];
      r.sport_hi = bounds[k][1];
    end
    if ($urandom_range(0, 1)) begin
      r.next_hdr_value = ($urandom_range(0, 1)) ? 8'd6 : 8'd17;
      r.next_hdr_mask  = 8'hff;
    end
    if ($urandom_range(0, 3) == 0) begin
      r.tcp_flags_value = 8'h02;
      r.tcp_flags_mask  = 8'h12;
    end
    if ($urandom_range(0, 4) == 0) begin
      r.dscp_value = 6'($urandom);
      r.dscp_mask  = 6'h38;
    end
    r.vrf_value = 10'($urandom_range(0, 7));
    r.vrf_mask = ($urandom_range(0, 5) == 0) ? 10'h000 : 10'h3ff;
    r.action = {$urandom, $urandom};
    return r;
  endfunction

  // Check images against reference
  function automatic void check_classify(cay_image_model model, cay_rule_set set, bit e,
                                         int unsigned count, string what, ref real bank_sum,
                                         ref int unsigned keys);
    cay_ref_model ref_model = new();
    int unsigned  bad = 0;
    for (int n = 0; n < int'(count); n++) begin
      cay_key_t k = key_for(set);
      cay_result_t want = ref_model.predict(set, k, e);
      int unsigned banks;
      bit fault;
      cay_result_t got = model.classify(k, e, banks, fault);
      bank_sum += banks;
      keys++;
      checks++;
      if (got != want || fault) begin
        bad++;
        if (bad <= 5)
          $display(
              "MISMATCH: %s epoch %0d key %0h: images give hit %0d rule %0d, reference hit %0d rule %0d%s",
              what,
              e,
              k,
              got.hit,
              got.rule,
              want.hit,
              want.rule,
              fault ? {" fault ", model.walk_note} : ""
          );
      end
    end
    failures += bad;
  endfunction

  // Make-before-break sequences
  task automatic test_updates(bit src_en, bit range_en, bit counters_en);
    cay_host host = new(src_en, range_en, counters_en);
    cay_image_model model = new(src_en, range_en, counters_en);
    cay_prefix_t pool[$];
    cay_rule_set set = new();
    real bank_sum = 0;
    int unsigned keys = 0;
    int unsigned rejected = 0;

    $display("-- updates: build SrcTrieEn %0d PortRangeEn %0d CountersEn %0d", src_en, range_en,
             counters_en);
    random_prefixes(100, pool, 3, 16);
    for (int step = 0; step < 10; step++) begin
      cay_rule_set next = host.current_set.clone();
      cay_axi_write_t q[$];
      string reason;
      string change;

      // Choose this step's change
      case (step)
        0: begin
          change = "initial load";
          for (int i = 0; i < 600; i++)
          next.rules[$urandom_range(0, RuleCount-1)] = random_rule(pool, src_en, range_en);
          next.default_action = 64'h1;
        end
        3: begin
          change = "re-encode to basic";
          host.scheme = SchemeBasic;
        end
        4: begin
          change = "re-encode to exclusive";
          host.scheme = SchemeExclusive;
        end
        5: begin
          change = "re-encode to adaptive";
          host.scheme = SchemeAdaptive;
        end
        6: begin
          change = "delete every rule";
          for (int i = 0; i < int'(RuleCount); i++) next.rules[i] = null;
        end
        default: begin
          change = "delete, add, move prefixes";
          for (int i = 0; i < int'(RuleCount); i++) begin
            if (!next.has(i)) continue;
            case ($urandom_range(
                0, 9
            ))
              0: next.rules[i] = null;
              1: if (src_en) next.rules[i].src = pool[$urandom_range(0, pool.size()-1)];
              2: next.rules[i].dst = pool[$urandom_range(0, pool.size()-1)];
              default: ;
            endcase
          end
          for (int i = 0; i < 100; i++) begin
            int index = $urandom_range(0, RuleCount - 1);
            if (!next.has(index) && !host.current_set.has(index))
              next.rules[index] = random_rule(pool, src_en, range_en);
          end
          next.default_action = {$urandom, $urandom};
        end
      endcase

      if (!host.stage(next, reason)) begin
        rejected++;
        check(0, $sformatf("step %0d (%s) rejected: %s", step, change, reason));
        continue;
      end
      $display("   step %0d %s: %0d rules, %0d writes before and %0d after the flip", step, change,
               next.count(), host.table_writes_before, host.table_writes_after);

      // Check both epochs at each step
      host.emit_before_flip(q);
      model.apply_all(q);
      check_classify(model, host.current_set, host.current_epoch, 300, "current epoch before flip",
                     bank_sum, keys);
      check_classify(model, next, !host.current_epoch, 300, "next epoch before flip", bank_sum,
                     keys);
      q.delete();
      host.emit_flip(q);
      model.apply_all(q);
      host.flipped();
      check(model.epoch == host.current_epoch, "epochs of host and images differ");
      check_classify(model, next, host.current_epoch, 300, "new epoch before retire", bank_sum,
                     keys);
      q.delete();
      host.emit_after_flip(q);
      model.apply_all(q);
      check_classify(model, next, host.current_epoch, 300, "new epoch after retire", bank_sum,
                     keys);
    end
    check_model(model);
    $display("   %0d keys, %0.2f banks enabled per key", keys, bank_sum / keys);
  endtask

  // Eight classes in bank pairs
  task automatic test_bank_masks();
    cay_host host = new(1, 1, 1);
    cay_image_model model = new(1, 1, 1);
    cay_prefix_t pool[$];
    cay_rule_set set = new();
    string reason;
    real bank_sum = 0;
    int unsigned keys = 0;

    $display("-- class table: eight classes over sixteen banks");
    random_prefixes(60, pool, 3);
    for (int v = 0; v < 8; v++) begin
      for (int i = 0; i < 200; i++) begin
        cay_raw_rule r = random_rule(pool, 1, 1);
        r.vrf_value = 10'(v);
        r.vrf_mask = 10'h3ff;
        set.rules[256*v+i] = r;
      end
    end
    check(host.stage(set, reason), {"class set rejected: ", reason});
    commit(host, model);
    check_classify(model, set, host.current_epoch, 2000, "eight classes", bank_sum, keys);
    $display("   %0d keys, %0.2f banks enabled per key", keys, bank_sum / keys);
    check(bank_sum / keys <= 3.0, "more than 3.0 banks per key on the class mix");
  endtask

  // Re-encode 1,000 prefixes
  task automatic test_reencode();
    cay_host host = new(1, 1, 1);
    cay_image_model model = new(1, 1, 1);
    cay_prefix_t pool[$];
    cay_rule_set set = new();
    cay_axi_write_t q[$];
    string reason;
    real bank_sum = 0;
    int unsigned keys = 0;
    int unsigned trie_writes = 0;
    int unsigned result_writes = 0;

    $display("-- re-encode: 1,000 referenced prefixes, exclusive to adaptive");
    random_prefixes(1000, pool, 2, 16);
    set.extra_prefixes[1] = pool;
    for (int i = 0; i < 1500; i++)
      set.rules[$urandom_range(0, RuleCount-1)] = random_rule(pool, 1, 1);
    host.scheme = SchemeExclusive;
    check(host.stage(set, reason), {"re-encode set rejected: ", reason});
    $display("   exclusive labels up to %0d bits", host.next_encoder[1].max_len);
    commit(host, model);

    host.reencode(SchemeAdaptive);
    check(host.last_ok, {"re-encode rejected: ", host.last_reason});
    $display("   adaptive labels up to %0d bits", host.next_encoder[1].max_len);
    host.emit_before_flip(q);
    foreach (q[i]) begin
      if (q[i].addr == RegCmd && q[i].data[2:0] == 3'd1) begin
        if (q[i].data[8:4] == 5'd7 || q[i].data[8:4] == 5'd8) trie_writes++;
        if (q[i].data[8:4] == 5'd9 || q[i].data[8:4] == 5'd10) result_writes++;
      end
    end
    $display("   %0d result writes, %0d rule writes, %0d trie word writes before the flip",
             result_writes, host.table_writes_before - result_writes - trie_writes, trie_writes);
    check(trie_writes == 0, "re-encode wrote trie words");
    model.apply_all(q);
    check_classify(model, set, host.current_epoch, 1000, "re-encode, current epoch", bank_sum,
                   keys);
    check_classify(model, set, !host.current_epoch, 1000, "re-encode, next epoch", bank_sum, keys);
    flip_and_retire(host, model);
    check_classify(model, set, host.current_epoch, 1000, "re-encode, after retire", bank_sum, keys);
    check_model(model);
  endtask

  // Winner of an ordered rule list
  function automatic int winner_index(cay_raw_rule order[$], cay_key_t k);
    foreach (order[i]) if (order[i].matches_key(k)) return i;
    return -1;
  endfunction

  // Rule modifications and moves near a full table
  task automatic test_rule_changes();
    cay_host host = new(1, 1, 1);
    cay_image_model model = new(1, 1, 1);
    cay_ref_model ref_model = new();
    cay_prefix_t pool[$];
    cay_rule_set set = new();
    int used[$];
    int unsigned modified = 0;
    int unsigned moved = 0;
    int unsigned rejected = 0;
    int unsigned why[string];
    string reason;
    real bank_sum = 0;
    int unsigned keys = 0;

    $display("-- rules: modifications and moves with 2,040 of 2,048 entries used");
    random_prefixes(300, pool, 3, 16);
    for (int i = 0; i < int'(RuleCount); i++) used.push_back(i);
    used.shuffle();
    for (int k = 0; k < 2040; k++) set.rules[used[k]] = random_rule(pool, 1, 1);
    check(host.stage(set, reason), {"rule set rejected: ", reason});
    commit(host, model);

    for (int n = 0; n < 300; n++) begin
      int from;
      int target = -1;
      int placed;
      bit modify = $urandom_range(0, 1);
      bit ok;
      cay_raw_rule r;
      cay_raw_rule order[$];
      cay_rule_set prior;
      #1;
      prior = host.current_set;
      do from = $urandom_range(0, RuleCount - 1); while (!prior.has(from));
      r = prior.rules[from].clone();
      if (modify) begin
        r.action = {$urandom, $urandom};
        if ($urandom_range(0, 1)) begin
          bit [15:0] bounds[4][2] = '{'{0, 1023}, '{80, 80}, '{1000, 2000}, '{5000, 5100}};
          int k = $urandom_range(0, 3);
          r.dport_lo = bounds[k][0];
          r.dport_hi = bounds[k][1];
        end
        if ($urandom_range(0, 3) == 0) r.next_hdr_mask = 8'h00;
        ok = host.modify_rule(from, r, placed, reason);
      end else begin
        do target = $urandom_range(0, RuleCount - 1); while (!prior.has(target));
        ok = host.move_rule(from, target, placed, reason);
      end
      if (!ok) begin
        string kind = reason;
        for (int i = 0; i < reason.len(); i++) begin
          if (reason[i] >= "0" && reason[i] <= "9") begin
            kind = reason.substr(0, i - 1);
            break;
          end
        end
        rejected++;
        if (!why.exists(kind)) begin
          why[kind] = 0;
          $display("   %s of rule %0d rejected: %s", text_if(modify, "modification", "move"), from,
                   reason);
        end
        why[kind]++;
        continue;
      end
      if (modify) modified++;
      else moved++;

      // Intended order of the rules
      for (int i = 0; i < int'(RuleCount); i++) begin
        if (i == target) order.push_back(r);
        if (i == from) begin
          if (modify) order.push_back(r);
          continue;
        end
        if (prior.has(i)) order.push_back(prior.rules[i]);
      end

      // Check both epochs, then the order kept
      begin
        cay_axi_write_t q[$];
        cay_rule_set next = host.next_set;
        host.emit_before_flip(q);
        model.apply_all(q);
        check_classify(model, prior, host.current_epoch, 100, "current epoch", bank_sum, keys);
        check_classify(model, next, !host.current_epoch, 100, "next epoch", bank_sum, keys);
        flip_and_retire(host, model);
        for (int k = 0; k < 200; k++) begin
          cay_rule_set only = new();
          cay_key_t key;
          cay_result_t got;
          int want;
          only.rules[0] = r;
          key = key_for(($urandom_range(0, 1)) ? only : next);
          got = ref_model.predict(next, key, host.current_epoch);
          want = winner_index(order, key);
          checks++;
          if (got.hit != (want >= 0) || (want >= 0 && got.action != order[want].action)) begin
            failures++;
            $display("MISMATCH: %s of rule %0d to %0d changed the winner of key %0h", text_if(
                     modify, "modification", "move"), from, placed, key);
          end
        end
      end
    end
    check_model(model);
    $display("   %0d modified, %0d moved, %0d rejected, %0d rules valid", modified, moved,
             rejected, host.current_set.count());
    foreach (why[kind]) $display("   rejected %0d times: %s...", why[kind], kind);
  endtask

  // Re-encode below some prefixes of a full trie
  task automatic test_reencode_below();
    cay_host host = new(1, 1, 1);
    cay_image_model model = new(1, 1, 1);
    cay_shape_source source = new(0);
    cay_rule_set set = new();
    cay_prefix_t live[$];
    cay_prefix_t roots[$];
    int unsigned below = 0;
    string reason;

    $display("-- re-encode: subtrees of about 1,000 prefixes in a trie of 8,192");
    while (live.size() < 8192) live.push_back(source.draw());
    set.extra_prefixes[1] = live;
    check(host.stage(set, reason), {"full trie rejected: ", reason});
    commit(host, model);
    foreach (live[i]) begin
      if (live[i].len != 40 || below >= 1000) continue;
      roots.push_back(live[i]);
      foreach (live[k]) if (live[k].len > 40 && prefix_covers(live[i], live[k].addr)) below++;
    end
    check(host.reencode_below(1, roots, SchemeExclusive, reason), {"re-encode rejected: ", reason});
    $display("   %0d roots, %0d prefixes below them, %0d labels changed, %0d trie words written",
             roots.size(), below, host.labels_changed, host.trie_words_written);
    check(host.trie_words_written == 0, "re-encode wrote trie words");
    check(host.labels_changed >= 1000 && host.labels_changed <= below, $sformatf(
          "%0d labels changed for %0d prefixes below the roots", host.labels_changed, below));
    commit(host, model);
    void'(check_walks(
        model, 1, host.current_epoch, live, 1'b0, host.cur_encoder[1], 1, "after the re-encode"
    ));
    check_model(model);
  endtask

  // Host rejections
  task automatic test_host_rejections();
    string reason;
    $display("-- host: rejections");
    begin
      cay_host host = new(0, 1, 1);
      cay_rule_set s = new();
      s.rules[0] = new();
      s.rules[0].src = make_prefix(128'h2001_0db8 << 96, 32);
      check(!host.stage(s, reason), "source prefix accepted without SrcTrieEn");
      $display("   no source trie: %s", reason);
    end
    begin
      cay_host host = new(1, 0, 1);
      cay_rule_set s = new();
      s.rules[0] = new();
      s.rules[0].dport_lo = 1000;
      s.rules[0].dport_hi = 2000;
      check(!host.stage(s, reason), "range accepted without PortRangeEn");
      $display("   no range encoder: %s", reason);
      s.rules[0].dport_lo = 1024;
      s.rules[0].dport_hi = 2047;
      check(host.stage(s, reason), {"aligned block rejected without PortRangeEn: ", reason});
    end
    begin
      cay_host host = new(1, 1, 1);
      cay_rule_set s = new();
      for (int i = 0; i < 9; i++) begin
        s.rules[i] = new();
        s.rules[i].sport_lo = 16'(100 + i);
        s.rules[i].sport_hi = 16'(200 + 3 * i);
      end
      check(!host.stage(s, reason), "nine source ranges accepted");
      $display("   nine ranges: %s", reason);
      s.rules[8] = null;
      check(host.stage(s, reason), {"eight source ranges rejected: ", reason});
    end
    begin
      cay_host host = new(1, 1, 1);
      cay_rule_set s = new();
      cay_rule_set t;
      cay_axi_write_t q[$];
      s.rules[5] = new();
      s.rules[5].action = 64'd1;
      void'(host.stage(s, reason));
      host.emit_before_flip(q);
      host.emit_flip(q);
      host.flipped();
      t = s.clone();
      t.rules[5].action = 64'd2;
      check(!host.stage(t, reason), "action change of a valid rule accepted");
      $display("   in-place change: %s", reason);
    end
    begin
      cay_host host = new(1, 1, 1);
      cay_rule_set s = new();
      cay_prefix_t chain[$];
      for (int i = 0; i < 21; i++) chain.push_back(make_prefix(128'h2001_0db8 << 96, 40 + 4 * i));
      s.extra_prefixes[1] = chain;
      check(!host.stage(s, reason), "21 nested prefixes accepted by the host");
      $display("   nesting: %s", reason);
    end
  endtask

  initial begin
    real t0;
    string part = "";
    int unsigned churn_changes = 60;
    if ($value$plusargs("CASES=%s", cases_dir)) $display("cases from %s", cases_dir);
    void'($value$plusargs("PART=%s", part));
    void'($value$plusargs("CHANGES=%d", churn_changes));
    t0 = wall_seconds();
    if (part == "" || part == "encoder") begin
      test_paper_example();
      test_encoder_limits();
    end
    if (part == "" || part == "images") begin
      test_host_rejections();
      test_packing();
      test_trie_random();
      test_bank_masks();
      test_reencode();
      test_updates(1, 1, 1);
      test_updates(0, 0, 0);
    end
    if (part == "" || part == "capacity") begin
      test_capacity();
      test_reencode_below();
    end
    if (part == "" || part == "rules") test_rule_changes();
    if (part == "" || part == "churn")
      for (int shape = 0; shape < 4; shape++) test_churn(shape, churn_changes);
    $display("%0d checks, %0d failures, %0.1f s", checks, failures, wall_seconds() - t0);
    void'($system({"rm -f ", clock_file}));
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
