// Key slot size tests: 80-bit and 128-bit slots side by side, and the key register rules

// Two encrypted regions of two pages each. Region 0 decrypts with slot 0 and region 1 with slot 1.
localparam logic [31:0] KEY_REGION_A = XIP_BASE;
localparam logic [31:0] KEY_REGION_B = XIP_BASE + 2 * XIP_PAGE;

// reads presented by ID and region (0 for A, 1 for B), counted from the last clear
int unsigned key_reads[4][2];

always @(posedge clk) begin
  if (rst_n && m_arvalid === 1'b1 && m_arready === 1'b1) begin
    if (m_araddr >= KEY_REGION_A && m_araddr < KEY_REGION_B) key_reads[m_arid][0]++;
    if (m_araddr >= KEY_REGION_B && m_araddr < KEY_REGION_B + 2 * XIP_PAGE) key_reads[m_arid][1]++;
  end
end

function automatic void key_clear_reads();
  foreach (key_reads[id, side]) key_reads[id][side] = 0;
endfunction

function automatic int unsigned key_reads_of(input int side, input bit prefetch);
  int unsigned total;
  total = 0;
  for (int id = 0; id < 4; id++) if ((id >= 2) == prefetch) total += key_reads[id][side];
  return total;
endfunction

// A ring of segments that take the two regions in turn. A segment is a few plain bundles and a
// hinted taken transfer to the next segment, so the fetch switches between the key sizes every few
// bundles. Some segments run straight over several lines so the prefetcher reads ahead in its
// region. The second region's code starts at another set offset so the laps mostly hit.
task automatic key_build_ring(input int segments, output code_image p);
  bundle_desc  placed[$];
  bundle_desc  transfers[$];
  bundle_desc  b;
  int unsigned starts[$];
  int unsigned cursor[2];
  int unsigned addr;
  int          side;
  int          straight;
  p = new();
  cursor[0] = KEY_REGION_A + 32'h100;
  cursor[1] = KEY_REGION_B + 32'h900;
  for (int s = 0; s < segments; s++) begin
    side = s % 2;
    addr = (cursor[side] & ~32'hF) + 16 + 2 * rng_range(0, 7);
    starts.push_back(addr);
    straight = rng_chance(25) ? rng_range(12, 24) : rng_range(1, 5);
    for (int i = 0; i < straight; i++) begin
      b = xip_plain_bundle(p, addr);
      placed.push_back(b);
      addr += 2 * b.len();
    end
    b = new();
    if (!p.shape(b, rng_range(3, 9), 1'b1, DECOMP_EN)) void'(p.shape(b, 3, 1'b1, DECOMP_EN));
    b.addr = addr;
    b.ctrl = rng_chance(50) ? CTRL_BRANCH : CTRL_JUMP;
    b.behaviour = BEH_ALWAYS;
    b.hint = 1'b1;
    b.decode = 2'(rng32());
    placed.push_back(b);
    transfers.push_back(b);
    cursor[side] = addr + 2 * b.len() + 16 * rng_range(0, 2);
  end
  foreach (transfers[s]) transfers[s].target_addr = starts[(s + 1) % segments];
  p.base = starts[0];
  p.limit = starts[0];
  foreach (placed[i]) p.add_placed(placed[i]);
  p.entry = starts[0];
  p.main_count = p.bundles.size();
endtask

// delivered bundles since cycle from: from each region, and how many follow one of the other region
task automatic key_count_switches(input longint unsigned from, output int unsigned per_side[2],
                                  output int unsigned switches);
  int          last_side;
  int          side;
  int unsigned addr;
  per_side = '{0, 0};
  switches = 0;
  last_side = -1;
  for (int i = deliver_at_or_after(from); i >= 0 && i < u_core.deliver_log.size(); i++) begin
    addr = u_core.deliver_log[i].addr;
    if (addr >= KEY_REGION_A && addr < KEY_REGION_B) side = 0;
    else if (addr >= KEY_REGION_B && addr < KEY_REGION_B + 2 * XIP_PAGE) side = 1;
    else continue;
    per_side[side]++;
    if (last_side >= 0 && side != last_side) switches++;
    last_side = side;
  end
endtask

// Code under an 80-bit and a 128-bit slot fetched interleaved, cold, warm, after an invalidate and
// with random bus timing, then again with the sizes swapped between the slots. The decode model
// compares every delivered bundle with the model's decryption.
task automatic test_xip_key_sizes();
  code_image       ring;
  int unsigned     per_side[2];
  int unsigned     switches;
  int unsigned     lines;
  bit              ring_lines[int unsigned];
  int unsigned     cold_reads;
  int unsigned     warm_reads;
  longint unsigned from;
  string           label;
  bit              expect_reads;

  key_build_ring(32, ring);
  foreach (ring.image[a]) ring_lines[xip_line(a)] = 1'b1;
  lines = ring_lines.num();
  expect_reads = XIP_EN && KEYSTREAM_EN;

  for (int round = 0; round < 2; round++) begin
    label = (round == 0) ? "slot0_80_slot1_128" : "slot0_128_slot1_80";
    xip_clear_env();
    xip_set_region(0, KEY_REGION_A, KEY_REGION_B - 1, 1'b1, 1'b0, 1'b1, 1'b0, rng32());
    xip_set_region(1, KEY_REGION_B, KEY_REGION_B + 2 * XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b1, rng32());
    xip_set_key(0, (round == 0) ? 128'(xip_random_key()) : xip_random_key128(), round == 1);
    xip_set_key(1, (round == 0) ? xip_random_key128() : 128'(xip_random_key()), round == 0);
    xip_ext_images = {ring};
    use_core_defaults();
    u_core.watchdog_limit = 2000;
    u_xmem.latency_min = 8;
    u_xmem.latency_max = 12;
    u_xmem.reorder = 1'b0;
    u_xmem.interleave = 1'b0;
    u_xmem.gap_percent = 0;
    u_xmem.arready_percent = 100;
    xip_setup(ring, 32'd0);
    u_apb.read_expect(REG_KEY_SIZE, KEYSTREAM_EN ? ((round == 0) ? 32'h2 : 32'h1) : 32'h0, 1'b0);
    u_apb.read_expect(REG_KEY_STATUS, KEYSTREAM_EN ? 32'h3 : 32'h0, 1'b0);
    check_apb({label, ": key registers"});

    // cold lap: demand misses and prefetches in both regions
    u_core.prog = ring;
    key_clear_reads();
    u_xmem.clear_stats();
    from = u_core.cycle;
    xip_redirect(ring.entry);
    xip_run(ring.bundles.size());
    xip_park();
    cold_reads = u_xmem.reads;
    key_count_switches(from, per_side, switches);
    tb_measure($sformatf("xip_key_sizes_%s_cold_reads_demand_A_B", label),
               $sformatf("%0d %0d", key_reads_of(0, 1'b0), key_reads_of(1, 1'b0)));
    tb_measure($sformatf("xip_key_sizes_%s_cold_reads_prefetch_A_B", label),
               $sformatf("%0d %0d", key_reads_of(0, 1'b1), key_reads_of(1, 1'b1)));
    tb_measure($sformatf("xip_key_sizes_%s_cold_switches", label), $sformatf("%0d", switches));
    if (expect_reads) begin
      if (key_reads_of(0, 1'b0) == 0 || key_reads_of(1, 1'b0) == 0) tb_fail({label, ": no demand miss in a region"});
      if (key_reads_of(0, 1'b1) == 0 || key_reads_of(1, 1'b1) == 0) tb_fail({label, ": no prefetch in a region"});
      if (switches < 16) tb_fail($sformatf("%s: only %0d switches between the regions", label, switches));
    end

    // warm laps: mostly hits, interleaved with the misses of lines that a prefetch evicted
    key_clear_reads();
    u_xmem.clear_stats();
    from = u_core.cycle;
    u_core.prog = ring;
    xip_redirect(ring.entry);
    xip_run(3 * ring.bundles.size());
    xip_park();
    warm_reads = u_xmem.reads;
    key_count_switches(from, per_side, switches);
    tb_measure($sformatf("xip_key_sizes_%s_lines_cold_reads_warm_reads", label),
               $sformatf("%0d %0d %0d", lines, cold_reads, warm_reads));
    if (expect_reads && warm_reads >= cold_reads) begin
      tb_fail($sformatf("%s: three warm laps read %0d lines, the cold lap %0d", label, warm_reads, cold_reads));
    end
    if (XIP_EN && KEYSTREAM_EN && (per_side[0] == 0 || per_side[1] == 0 || switches < 48)) begin
      tb_fail($sformatf("%s: warm laps delivered %0d and %0d bundles with %0d switches", label, per_side[0],
                        per_side[1], switches));
    end

    // after an invalidate, with random latency, reordering across IDs, gaps and backpressure
    xip_invalidate_all();
    u_xmem.latency_min = 1;
    u_xmem.latency_max = 30;
    u_xmem.reorder = 1'b1;
    u_xmem.interleave = 1'b1;
    u_xmem.gap_percent = 20;
    u_xmem.arready_percent = 70;
    u_core.ready_percent = 75;
    u_core.resolve_max = 6;
    key_clear_reads();
    u_core.prog = ring;
    xip_redirect(ring.entry);
    xip_background_stop = 1'b0;
    fork
      xip_background_invalidates(150, 500, ring);
    join_none
    xip_run(6 * ring.bundles.size());
    xip_background_stop = 1'b1;
    wait fork;
    xip_park();
    tb_measure($sformatf("xip_key_sizes_%s_random_reads_A_B", label),
               $sformatf("%0d %0d", key_reads_of(0, 1'b0) + key_reads_of(0, 1'b1),
                         key_reads_of(1, 1'b0) + key_reads_of(1, 1'b1)));
    stop_core();
    check_apb(label);
  end
  tb_measure("xip_key_sizes_bundles", $sformatf("%0d", u_core.checked));
endtask

// Key register rules

// A key register write. The response comes from the model, and where the build has keys it must
// be the one that the rule under test gives.
task automatic key_rule_write(input string rule, input logic [11:0] offset, input logic [31:0] data,
                              input bit rule_error, input logic [3:0] strobes = 4'hF);
  bit predicted;
  predicted = model.key_register_write(offset, data, strobes);
  if ((KEYSTREAM_EN || strobes != 4'hF) && predicted != rule_error) begin
    tb_fail($sformatf("%s: the model answers the write of 0x%08h to 0x%03h with error %0b", rule, data, offset,
                      predicted));
  end
  u_apb.write_expect(offset, data, predicted, strobes);
endtask

// KEY_STATUS and KEY_SIZE as the model has them, and every key word reading zero
task automatic key_rule_check(input string rule, input bit all_words = 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, model.key_status(), 1'b0);
  u_apb.read_expect(REG_KEY_SIZE, model.key_size_register(), 1'b0);
  if (all_words) begin
    for (int w = 0; w < 4; w++) begin
      u_apb.read_expect(REG_KEY0 + 12'(4 * w), 32'd0, 1'b0);
      u_apb.read_expect(REG_KEY1 + 12'(4 * w), 32'd0, 1'b0);
    end
  end
  check_apb(rule);
endtask

// The words of a slot in random order, with one word written with another value first, so that it
// is written twice before the last word. KEY_STATUS is checked after every write, and the slot
// must load with the write that completes its words, counting those written before the task.
task automatic key_rule_load(input string rule, input int slot, input logic [127:0] key, input bit wide,
                             input logic [3:0] written_before = 4'b0000);
  int          order[$];
  int          word;
  int          twice;
  int          pick;
  logic [3:0]  written;
  logic [3:0]  needed;
  logic [11:0] base;
  logic [31:0] data;
  logic [31:0] status;
  base = (slot == 0) ? REG_KEY0 : REG_KEY1;
  needed = wide ? 4'b1111 : 4'b0111;
  written = written_before;
  for (int w = 0; w < (wide ? 4 : 3); w++) order.push_back(w);

  // shuffled from the testbench's own random source, so the order follows the seed alone
  for (int i = order.size() - 1; i > 0; i--) begin
    pick = rng_range(0, i);
    word = order[i];
    order[i] = order[pick];
    order[pick] = word;
  end
  // Words written before the load come first, so the slot loads on the last write of the
  // order and not on a rewrite of an earlier word.
  for (int i = 0, front = 0; i < order.size(); i++) begin
    if (written_before[order[i]]) begin
      word = order[i];
      order.delete(i);
      order.insert(front, word);
      front++;
    end
  end
  twice = rng_range(0, order.size() - 2);
  order.insert(rng_range(0, twice), -1 - order[twice]);
  foreach (order[i]) begin
    word = (order[i] < 0) ? -1 - order[i] : order[i];
    data = key[32*word+:32];
    if (order[i] < 0) data = ~data;
    if (word == 2 && !wide) data[31:16] = 16'(rng32());
    key_rule_write($sformatf("%s, word %0d", rule, word), base + 12'(4 * word), data, 1'b0);
    written[word] = 1'b1;
    status = model.key_status();
    if (KEYSTREAM_EN && status[slot] != ((written & needed) == needed)) begin
      tb_fail($sformatf("%s: the model has slot %0d loaded %0b after %0d writes", rule, slot, status[slot],
                        i + 1));
    end
    key_rule_check($sformatf("%s, after word %0d", rule, word));
  end
endtask

// A reset that ends with a transfer in its first cycle: the first write is given here.
task automatic key_rule_reset(input string rule, input logic [11:0] offset, input logic [31:0] data,
                              input bit rule_error);
  reg_reset_now(rng_range(1, 4));
  rst_n <= 1'b1;
  model.reset_keys();
  key_rule_write(rule, offset, data, rule_error);
  key_rule_check(rule, 1'b1);
endtask

task automatic test_key_access();
  logic [127:0] key0;
  logic [127:0] key1;
  key0 = xip_random_key128();
  key1 = xip_random_key128();

  use_core_defaults();
  u_core.active = 1'b0;
  u_q.set_request(1'b0);
  reset_dut(8);
  new_model();
  key_rule_check("reset values", 1'b1);

  // sizes while no word is written, the same value, reserved bits and partial strobes
  key_rule_write("KEY_SIZE rewritten with its value", REG_KEY_SIZE, 32'h0, 1'b0);
  key_rule_write("KEY_SIZE, both slots at 128 bits", REG_KEY_SIZE, 32'h3, 1'b0);
  key_rule_check("KEY_SIZE 3");
  key_rule_write("KEY_SIZE with reserved bits", REG_KEY_SIZE, 32'hFFFF_FFFD, 1'b0);
  key_rule_check("KEY_SIZE 1");
  key_rule_write("KEY_SIZE, partial strobe", REG_KEY_SIZE, 32'h2, 1'b1, 4'b0111);
  key_rule_write("KEY1_W3, partial strobe", REG_KEY1 + 12'hC, 32'h2, 1'b1, 4'b1110);
  key_rule_check("partial strobes", 1'b1);

  // W3 of the 80-bit slot 1 is refused and does not count as a word
  key_rule_write("KEY1_W3 of an 80-bit slot", REG_KEY1 + 12'hC, key1[127:96], 1'b1);
  key_rule_check("after KEY1_W3 of an 80-bit slot");
  key_rule_write("KEY_SIZE after a refused W3", REG_KEY_SIZE, 32'h3, 1'b0);
  key_rule_write("KEY_SIZE back to 80 bits for slot 1", REG_KEY_SIZE, 32'h1, 1'b0);
  key_rule_check("KEY_SIZE 1 again");

  // slot 0 started: its size is fixed, and a write that would also change slot 1 is refused whole
  key_rule_write("first word of slot 0", REG_KEY0 + 12'h4, ~key0[63:32], 1'b0);
  key_rule_write("KEY_SIZE after a key word", REG_KEY_SIZE, 32'h0, 1'b1);
  key_rule_write("KEY_SIZE changing both slots after a key word", REG_KEY_SIZE, 32'h2, 1'b1);
  key_rule_check("KEY_SIZE unchanged after refused writes");
  key_rule_write("KEY_SIZE with the same value after a key word", REG_KEY_SIZE, 32'h1, 1'b0);
  key_rule_load("slot 0 at 128 bits", 0, key0, 1'b1, 4'b0010);
  for (int w = 0; w < 4; w++) key_rule_write("word of a loaded slot", REG_KEY0 + 12'(4 * w), rng32(), 1'b1);
  key_rule_write("KEY_SIZE of a loaded slot", REG_KEY_SIZE, 32'h0, 1'b1);
  key_rule_check("slot 0 loaded", 1'b1);

  // slot 1 at 80 bits, then zeroized
  key_rule_load("slot 1 at 80 bits", 1, key1, 1'b0);
  key_rule_write("KEY_SIZE of a loaded 80-bit slot", REG_KEY_SIZE, 32'h3, 1'b1);
  key_rule_write("KEY_ZEROIZE of slot 1", REG_KEY_ZEROIZE, 32'h2, 1'b0);
  key_rule_check("slot 1 zeroized");
  key_rule_write("KEY_SIZE after a zeroize", REG_KEY_SIZE, 32'h3, 1'b1);
  key_rule_write("KEY_SIZE with the same value after a zeroize", REG_KEY_SIZE, 32'h1, 1'b0);
  key_rule_write("KEY1_W0 of a zeroized slot", REG_KEY1, rng32(), 1'b1);
  key_rule_write("KEY1_W3 of a zeroized slot", REG_KEY1 + 12'hC, rng32(), 1'b1);
  key_rule_write("second KEY_ZEROIZE of slot 1", REG_KEY_ZEROIZE, 32'h2, 1'b0);
  key_rule_check("slot 1 still zeroized", 1'b1);

  // a zeroize of a slot with no word also fixes its size
  key_rule_reset("KEY_ZEROIZE in the first cycle after reset", REG_KEY_ZEROIZE, 32'h1, 1'b0);
  key_rule_write("KEY_SIZE of a zeroized empty slot", REG_KEY_SIZE, 32'h1, 1'b1);
  key_rule_write("KEY_SIZE of the other slot", REG_KEY_SIZE, 32'h2, 1'b0);
  key_rule_check("slot 0 zeroized, slot 1 at 128 bits");

  // Reset in the middle of loading a 128-bit slot. The first write after it takes the size back
  // to 80 bits, so W3 is refused, and words from before the reset do not count.
  key_rule_reset("KEY_SIZE in the first cycle after reset", REG_KEY_SIZE, 32'h2, 1'b0);
  key_rule_write("KEY1_W3 before the reset", REG_KEY1 + 12'hC, key1[127:96], 1'b0);
  key_rule_write("KEY1_W0 before the reset", REG_KEY1, key1[31:0], 1'b0);
  key_rule_check("slot 1 half loaded");
  key_rule_reset("KEY1_W3 in the first cycle after reset", REG_KEY1 + 12'hC, key1[127:96], 1'b1);
  key_rule_write("KEY1_W1 after the reset", REG_KEY1 + 12'h4, key1[63:32], 1'b0);
  key_rule_write("KEY1_W2 after the reset", REG_KEY1 + 12'h8, key1[95:64], 1'b0);
  key_rule_check("slot 1 not loaded by words from before the reset");
  key_rule_write("KEY1_W0 after the reset", REG_KEY1, key1[31:0], 1'b0);
  key_rule_check("slot 1 loaded at 80 bits");

  // a key word in the first cycle after a reset that cut a 128-bit load short
  key_rule_write("KEY_SIZE for slot 0", REG_KEY_SIZE, 32'h1, 1'b0);
  key_rule_write("KEY0_W3 before the reset", REG_KEY0 + 12'hC, key0[127:96], 1'b0);
  key_rule_reset("KEY0_W2 in the first cycle after reset", REG_KEY0 + 12'h8, key0[95:64], 1'b0);
  key_rule_write("KEY_SIZE after the first-cycle word", REG_KEY_SIZE, 32'h1, 1'b1);
  key_rule_load("slot 1 at 80 bits after the reset", 1, key1, 1'b0);
  key_rule_check("end", 1'b1);
endtask

// dispatch
task automatic run_key_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "xip_key_sizes": fork test_xip_key_sizes(); join
    "key_access":    fork test_key_access(); join
    default: found = 1'b0;
  endcase
endtask
