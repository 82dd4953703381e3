// Table preload

// Words per SRAM row of each level, as the macro rows hold them
function automatic int unsigned preload_row_words(int unsigned level);
  return level == 1 ? 64 : 256;
endfunction

// Images to store by level, row and word of the row
image_t preload_words[1:LevelRoute][int unsigned][int unsigned];
logic [VrfEntryBits-1:0] preload_vrf_words[int unsigned];
event preload_go;

// Write the bucket rows of every level and the VRF table straight into the memories behind
// cay_sram_array (u_dut.u_level1, u_level2, u_level3, u_route: gen_row[r].u_sram.u_array;
// u_dut.u_frontend.u_vrf_table.u_array), the flop model or the macro models of the build.
`ifndef CAY_USE_MACROS
// Store each word behind the array's address pattern
`define CAY_ROUTE_TB_PRELOAD_LEVEL(level_path, level, rows, width) \
for (genvar r = 0; r < rows; r++) begin : gen_preload_row \
  always @(preload_go) begin \
    if (preload_words[level].exists(r)) begin \
      automatic image_t words[int unsigned] = preload_words[level][r]; \
      foreach (words[a]) begin \
        level_path.gen_row[r].u_sram.u_array.gen_flops.mem_q[a] = \
            words[a][width-1:0] ^ level_path.gen_row[r].u_sram.u_array.gen_flops.pattern(a); \
      end \
    end \
  end \
end

if (1) begin : gen_preload_level1
  `CAY_ROUTE_TB_PRELOAD_LEVEL(u_dut.u_level1, 1, 1, UpperWordBits)
end
if (1) begin : gen_preload_level2
  `CAY_ROUTE_TB_PRELOAD_LEVEL(u_dut.u_level2, 2, 1, UpperWordBits)
end
if (1) begin : gen_preload_level3
  `CAY_ROUTE_TB_PRELOAD_LEVEL(u_dut.u_level3, 3, 4, UpperWordBits)
end
if (1) begin : gen_preload_route
  `CAY_ROUTE_TB_PRELOAD_LEVEL(u_dut.u_route, 4, 80, RouteWordBits)
end

always @(preload_go) begin
  foreach (preload_vrf_words[vrf]) begin
    u_dut.u_frontend.u_vrf_table.u_array.gen_flops.mem_q[vrf] =
      preload_vrf_words[vrf] ^ u_dut.u_frontend.u_vrf_table.u_array.gen_flops.pattern(vrf);
  end
end
`undef CAY_ROUTE_TB_PRELOAD_LEVEL
`else
// Split each word over the macros of its row, 256 bits to a macro from bit 0 up. The
// testbench states the split itself, so a wrapper that tiles the bits or the words
// differently fails the read-back instead of agreeing with the preload.
localparam int unsigned PreloadMacroBits = 256;
localparam int unsigned PreloadVrfMacroBits = 39;

// Store each slice behind the macro model's address pattern
`define CAY_ROUTE_TB_PRELOAD_MACROS(level_path, level, rows, width, shape) \
for (genvar r = 0; r < rows; r++) begin : gen_preload_row \
  for (genvar c = 0; c < width / PreloadMacroBits; c++) begin : gen_preload_column \
    always @(preload_go) begin \
      if (preload_words[level].exists(r)) begin \
        automatic image_t words[int unsigned] = preload_words[level][r]; \
        foreach (words[a]) begin \
          level_path.gen_row[r].u_sram.u_array.gen_macros.gen_row[0].gen_column[c].shape.u_macro.u_model.mem_q[a] = \
              words[a][c*PreloadMacroBits+:PreloadMacroBits] ^ \
              level_path.gen_row[r].u_sram.u_array.gen_macros.gen_row[0].gen_column[c].shape.u_macro.u_model.pattern(a); \
        end \
      end \
    end \
  end \
end

if (1) begin : gen_preload_level1
  `CAY_ROUTE_TB_PRELOAD_MACROS(u_dut.u_level1, 1, 1, UpperWordBits, gen_short)
end
if (1) begin : gen_preload_level2
  `CAY_ROUTE_TB_PRELOAD_MACROS(u_dut.u_level2, 2, 1, UpperWordBits, gen_wide)
end
if (1) begin : gen_preload_level3
  `CAY_ROUTE_TB_PRELOAD_MACROS(u_dut.u_level3, 3, 4, UpperWordBits, gen_wide)
end
if (1) begin : gen_preload_route
  `CAY_ROUTE_TB_PRELOAD_MACROS(u_dut.u_route, 4, 80, RouteWordBits, gen_wide)
end

// Pad each VRF entry with zeros to the width of its macro, as the wrapper does
always @(preload_go) begin
  foreach (preload_vrf_words[vrf]) begin
    u_dut.u_frontend.u_vrf_table.u_array.gen_macros.gen_row[0].gen_column[0].gen_narrow.u_macro.u_model.mem_q[vrf] =
      PreloadVrfMacroBits'(preload_vrf_words[vrf]) ^
      u_dut.u_frontend.u_vrf_table.u_array.gen_macros.gen_row[0].gen_column[0].gen_narrow.u_macro.u_model.pattern(vrf);
  end
end
`undef CAY_ROUTE_TB_PRELOAD_MACROS
`endif

// Plan a whole VRF in the host and the reference without sending it
function automatic bit preload_vrf(int unsigned vrf, cay_route_table table_in);
  cay_route_change change;
  write_op_t ops[$];
  int unsigned freed[$];
  bit ok;
  change = new();
  change.vrf = vrf;
  change.whole = 1'b1;
  change.valid = 1'b1;
  change.table_new = table_in;
  ref_model.begin_change(change);
  ok = host.plan(change, ops, freed);
  if (!ok) begin
    ref_model.abort();
    fail($sformatf(
         "preload: vrf %0d with %0d routes rejected: %s", vrf, table_in.size(), host.reason));
    return 1'b0;
  end
  ref_model.commit();
  return 1'b1;
endfunction

// Store every image that the host holds, between two clock edges
task automatic preload_tables();
  int unsigned count[1:LevelRoute];
  foreach (count[level]) count[level] = 0;
  for (int unsigned level = 1; level <= LevelRoute; level++) preload_words[level].delete();
  foreach (host.memory.words[slot]) begin
    int unsigned level;
    int unsigned index;
    int unsigned depth;
    level = slot >> BucketIndexWidth;
    index = slot & ((1 << BucketIndexWidth) - 1);
    depth = preload_row_words(level);
    preload_words[level][index/depth][index%depth] = host.memory.words[slot];
    count[level]++;
  end
  preload_vrf_words = host.memory.vrf;
  note($sformatf(
       "preload: %0d/%0d/%0d/%0d buckets per level and %0d VRF entries",
       count[1],
       count[2],
       count[3],
       count[4],
       preload_vrf_words.size()
       ));
  @(negedge clk);
  ->preload_go;
  #1;
endtask

// Read a spread of the preloaded words back through the window
task automatic preload_readback(int unsigned per_level);
  int unsigned slots[1:LevelRoute][$];
  int unsigned compared;
  compared = 0;
  foreach (host.memory.words[slot]) slots[slot>>BucketIndexWidth].push_back(slot);
  for (int unsigned level = 1; level <= LevelRoute; level++) begin
    int unsigned total;
    total = slots[level].size();
    for (int unsigned k = 0; k < per_level && k < total; k++) begin
      int unsigned slot;
      image_t seen;
      image_t want;
      slot = slots[level][per_level>=total?k : k*(total-1)/(per_level-1)];
      want = host.memory.words[slot];
      read_bucket(level, slot & ((1 << BucketIndexWidth) - 1), seen);
      if (seen != want)
        fail($sformatf(
             "preload read-back of level %0d index %0d differs%s",
             level,
             slot & ((1 << BucketIndexWidth) - 1),
             image_diff(
                 seen, want
             )
             ));
      compared++;
    end
  end
  foreach (host.memory.vrf[vrf]) begin
    logic [VrfEntryBits-1:0] entry;
    if (vrf % 97 != 0 && vrf > 4) continue;
    read_vrf(vrf, entry);
    check(entry == host.memory.vrf[vrf], $sformatf(
          "preload read-back of VRF %0d gave 0x%05h, stored 0x%05h",
          vrf,
          entry,
          host.memory.vrf[vrf]
          ));
    compared++;
  end
  note($sformatf("preload read-back: %0d words compared", compared));
endtask
