// Top-level tests, included in tb_top

// helpers

bit traffic_stop;
bit traffic_done;

function automatic int unsigned packet_offset(int unsigned addr);
  /* verilator no_inline_task */
  return (addr >> 1) & 7;
endfunction

function automatic void use_core_defaults();
  u_core.ready_percent = 100;
  u_core.resolve_min = 1;
  u_core.resolve_max = 3;
  u_core.interrupt_permille = 0;
  u_core.again_permille = 0;
  u_core.completed_redirect_permille = 0;
  u_core.wake_min = 1;
  u_core.wake_max = 8;
  u_core.auto_wake = 1'b1;
  u_core.train = 1'b1;
  u_core.train_percent = 100;
  u_core.fault_resume_next = 1'b0;
  u_core.interrupt_anywhere_percent = 0;
  u_core.spurious_wake_permille = 0;
  u_core.timing_check = 1'b0;
  u_core.watchdog_limit = 400;
  u_core.fault_targets.delete();
  u_core.clear_logs();
  u_core.clear_counts();
endfunction

task automatic run_until_checked(input int unsigned count);
  u_core.wait_checked(count);
endtask

// first presentation after a cycle, or -1
function automatic int present_after(longint unsigned after);
  foreach (u_core.present_log[i]) begin
    if (u_core.present_log[i].cycle > after) return i;
  end
  return -1;
endfunction

function automatic int deliver_at_or_after(longint unsigned after);
  foreach (u_core.deliver_log[i]) begin
    if (u_core.deliver_log[i].cycle >= after) return i;
  end
  return -1;
endfunction

// random loader bursts into [first, last], mirrored in loader_shadow
task automatic loader_traffic(input int unsigned first, input int unsigned last,
                              input int bursts, input int partial_percent);
  logic [63:0] data[$];
  logic [7:0]  strb[$];
  logic [1:0]  resp;
  logic [31:0] addr;
  logic [31:0] beat;
  int          beats;
  bit          wrap;
  for (int n = 0; n < bursts && !traffic_stop; n++) begin
    wrap = rng_chance(30);
    if (wrap) begin
      beats = 2 << rng_range(0, 3);
    end else begin
      beats = rng_range(1, 16);
    end
    addr = first + 8 * rng_range(0, int'((last - first + 1) / 8) - 17);
    if (!wrap && ((addr & 32'hFFF) + 8 * beats > 32'h1000)) beats = int'((32'h1000 - (addr & 32'hFFF)) / 8);
    data.delete();
    strb.delete();
    for (int i = 0; i < beats; i++) begin
      data.push_back({rng32(), rng32()});
      strb.push_back(rng_chance(partial_percent) ? 8'(rng32()) : 8'hFF);
      beat = u_loader.beat_addr(addr, beats, wrap, i);
      for (int b = 0; b < 8; b++) begin
        if (strb[i][b]) loader_shadow[beat + b] = data[i][8*b +: 8];
      end
    end
    u_loader.write_burst(addr, wrap, data, strb, resp);
    if (resp != 2'b00) tb_fail($sformatf("loader write at 0x%08h got response %0d", addr, resp));
  end
endtask

// read back every shadowed byte through the loader, in four-beat WRAP bursts from a random beat
task automatic loader_check_shadow(input int unsigned first, input int unsigned last);
  logic [63:0] data[$];
  logic [1:0]  resp;
  int unsigned mismatches;
  int unsigned checked_bytes;
  logic [31:0] beat;
  logic [31:0] start;
  mismatches = 0;
  checked_bytes = 0;
  for (int unsigned addr = first & ~32'h1F; addr <= last; addr += 32) begin
    bit any;
    any = 1'b0;
    for (int b = 0; b < 32; b++) any |= loader_shadow.exists(addr + b);
    if (!any) continue;
    start = addr + 8 * rng_range(0, 3);
    u_loader.read_burst(start, 4, 1'b1, data, resp);
    if (resp != 2'b00) tb_fail($sformatf("loader read at 0x%08h got response %0d", start, resp));
    for (int i = 0; i < 4; i++) begin
      beat = u_loader.beat_addr(start, 4, 1'b1, i);
      for (int b = 0; b < 8; b++) begin
        if (loader_shadow.exists(beat + b)) begin
          checked_bytes++;
          if (data[i][8*b +: 8] !== loader_shadow[beat + b]) begin
            mismatches++;
            if (mismatches < 5) begin
              $display("loader read back 0x%08h: 0x%02h, expected 0x%02h", beat + b,
                       data[i][8*b +: 8], loader_shadow[beat + b]);
            end
          end
        end
      end
    end
  end
  tb_measure($sformatf("%s_readback_bytes", name), $sformatf("%0d", checked_bytes));
  if (mismatches != 0) tb_fail($sformatf("%0d bytes read back wrong through the loader", mismatches));
endtask

// smoke

task automatic test_smoke();
  gen_cfg cfg;
  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h100 + 2 * rng_range(0, 7), 40);
  use_core_defaults();
  loader_fill = 1'b1;
  bring_up(prog);
  run_until_checked(120);
  stop_core();
  tb_measure("smoke_bundles", $sformatf("%0d", u_core.checked));
endtask

// throughput

task automatic throughput_phase(input string label, input gen_cfg cfg, input int count,
                                output int pairs, output longint unsigned cycles,
                                input int unsigned start = 0);
  int unsigned worst;
  bit [7:0]    offsets;
  prog = new();
  prog.build_straight(cfg, ((start != 0) ? start : TCM_BASE + 32'h200) + 2 * rng_range(0, 7), count);
  use_core_defaults();
  bring_up(prog);
  run_until_checked(3 * count);
  stop_core();
  sequential_rate(1, u_core.deliver_log.size() - 1, pairs, cycles, worst);
  offsets = '0;
  foreach (u_core.deliver_log[i]) offsets[packet_offset(u_core.deliver_log[i].addr)] = 1'b1;
  tb_measure($sformatf("throughput_%s", label), ratio(pairs, cycles));
  tb_measure($sformatf("throughput_%s_worst_gap", label), $sformatf("%0d", worst));
  if (pairs < count) tb_fail($sformatf("%s: only %0d sequential pairs measured", label, pairs));
  if (cfg.all_18_byte && offsets != 8'hFF) begin
    tb_fail($sformatf("%s: bundle start offsets %b, not all eight", label, offsets));
  end
endtask

task automatic test_throughput();
  gen_cfg          cfg;
  int              pairs;
  longint unsigned cycles;
  int              total_pairs;
  longint unsigned total_cycles;
  total_pairs = 0;
  total_cycles = 0;

  cfg = default_cfg();
  throughput_phase("mix", cfg, 400, pairs, cycles);
  total_pairs += pairs;
  total_cycles += cycles;

  cfg = default_cfg();
  cfg.all_18_byte = 1'b1;
  throughput_phase("18_byte", cfg, 240, pairs, cycles);
  total_pairs += pairs;
  total_cycles += cycles;

  cfg = default_cfg();
  cfg.max_slots = 1;
  cfg.pct_compress = 100;
  throughput_phase("shortest", cfg, 400, pairs, cycles);
  total_pairs += pairs;
  total_cycles += cycles;

  cfg = default_cfg();
  cfg.pct_compress = 70;
  cfg.min_slots = 3;
  throughput_phase("compressed", cfg, 400, pairs, cycles);
  total_pairs += pairs;
  total_cycles += cycles;

  cfg = default_cfg();
  throughput_phase("bank_boundary", cfg, 400, pairs, cycles, BANK1 - 32'h600);
  total_pairs += pairs;
  total_cycles += cycles;

  // ends a few bytes short of the TCM end, so fetch ahead runs out of the TCM
  cfg = default_cfg();
  cfg.all_18_byte = 1'b1;
  throughput_phase("tcm_end", cfg, 200, pairs, cycles, TCM_BASE + TCM_BYTES - 200 * 18 - 32);
  total_pairs += pairs;
  total_cycles += cycles;

  tb_measure("throughput_bundles_per_cycle", ratio(total_pairs, total_cycles));
  if (total_cycles != longint'(total_pairs)) begin
    tb_fail($sformatf("%0d sequential bundles took %0d cycles with decode ready", total_pairs,
                      total_cycles));
  end
endtask

// redirect latency

task automatic test_redirect_latency();
  redirect_latency_phase("bank0", TCM_BASE + 32'h300);
  redirect_latency_phase("bank1", BANK1 + 32'h300);
endtask

task automatic redirect_latency_phase(input string label, input int unsigned start);
  gen_cfg          cfg;
  int              index;
  int unsigned     target;
  int              first;
  longint unsigned at;
  int unsigned     latency;
  int unsigned     worst[8];
  int unsigned     best[8];
  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, start, 300);
  use_core_defaults();
  bring_up(prog);
  run_until_checked(40);
  foreach (worst[o]) begin
    worst[o] = 0;
    best[o] = '1;
  end

  for (int round = 0; round < 4; round++) begin
    for (int offset = 0; offset < 8; offset++) begin
      index = prog.find_offset(offset, rng_range(5, 200));
      if (index < 0) index = prog.find_offset(offset, 0);
      if (index < 0) tb_fail($sformatf("no bundle starts at parcel offset %0d", offset));
      target = prog.bundles[index].addr;
      repeat (rng_range(0, 5)) @(posedge clk);
      u_core.redirect(target);
      at = u_core.last_redirect;
      repeat (10) @(posedge clk);
      first = present_after(at);
      if (first < 0) tb_fail($sformatf("nothing presented after the redirect to 0x%08h", target));
      if (u_core.present_log[first].addr != target) begin
        tb_fail($sformatf("redirect to 0x%08h presented 0x%08h first", target,
                          u_core.present_log[first].addr));
      end
      latency = 32'(u_core.present_log[first].cycle - at);
      if (latency > worst[offset]) worst[offset] = latency;
      if (latency < best[offset]) best[offset] = latency;
    end
  end
  stop_core();

  for (int offset = 0; offset < 8; offset++) begin
    tb_measure($sformatf("redirect_latency_%s_offset%0d", label, offset),
               (best[offset] == worst[offset]) ? $sformatf("%0d", worst[offset])
                                               : $sformatf("%0d..%0d", best[offset], worst[offset]));
  end
  foreach (worst[o]) begin
    if (worst[o] != 4 || best[o] != 4) begin
      tb_fail($sformatf("redirect to parcel offset %0d: first bundle %0d..%0d cycles later, not 4", o,
                        best[o], worst[o]));
    end
  end
endtask

// BTB bubble: a ring of segments, each a straight bundle and a taken transfer, covering every
// pair of branch end offset and target offset

task automatic build_ring(input int segments, input bit use_branches);
  bundle_desc      straight;
  bundle_desc      second;
  bundle_desc      transfer;
  int              found;
  int unsigned     start;
  int unsigned     first_start;
  int unsigned     next_start;
  int              end_offset;
  int              target_offset;
  int              combos[$];
  bundle_desc      pending_transfer;
  prog = new();
  for (int i = 0; i < 64; i++) combos.push_back(i);
  for (int i = 63; i > 0; i--) begin
    int j;
    int t;
    j = rng_range(0, i);
    t = combos[i];
    combos[i] = combos[j];
    combos[j] = t;
  end

  start = TCM_BASE + 32'h400 + 2 * (combos[segments-1] % 8);
  first_start = start;
  prog.base = TCM_BASE + 32'h400;
  prog.entry = start;
  prog.limit = start;
  for (int s = 0; s < segments; s++) begin
    end_offset = combos[s] / 8;
    target_offset = combos[s] % 8;

    // one or two straight bundles and the transfer, with lengths that put the transfer's end
    // where we want it (without compressed slots every length is odd)
    found = 0;
    for (int tries = 0; tries < 400 && found == 0; tries++) begin
      int lengths[3];
      int count;
      int total;
      count = rng_range(2, 3);
      total = 0;
      for (int i = 0; i < count; i++) begin
        lengths[i] = (i == count - 1) ? rng_range(3, 9) : rng_range(2, 9);
        total += lengths[i];
      end
      if ((int'(packet_offset(start)) + total - 1) % 8 != end_offset) continue;
      straight = new();
      second = new();
      transfer = new();
      if (!prog.shape(straight, lengths[0], 1'b0, DECOMP_EN)) continue;
      if (count == 3 && !prog.shape(second, lengths[1], 1'b0, DECOMP_EN)) continue;
      if (!prog.shape(transfer, lengths[count-1], 1'b1, DECOMP_EN)) continue;
      found = count;
    end
    if (found == 0) tb_fail("ring generator found no bundle lengths");
    straight.addr = start;
    straight.decode = 2'(rng32());
    prog.add_placed(straight);
    transfer.addr = start + 2 * straight.len();
    if (found == 3) begin
      second.addr = transfer.addr;
      second.decode = 2'(rng32());
      prog.add_placed(second);
      transfer.addr = second.addr + 2 * second.len();
    end
    transfer.decode = 2'(rng32());
    transfer.ctrl = (use_branches && rng_chance(50)) ? CTRL_BRANCH : CTRL_JUMP;
    transfer.behaviour = BEH_ALWAYS;
    transfer.hint = 1'b1;

    // the next segment starts at least one packet later, at the target offset
    next_start = transfer.addr + 2 * transfer.len() + 16 + 16 * rng_range(0, 2);
    next_start = (next_start & ~32'hF) + 2 * target_offset;
    if (s == segments - 1) next_start = first_start;
    transfer.target_addr = next_start;
    prog.add_placed(transfer);
    start = next_start;
  end
  prog.main_count = prog.bundles.size();
endtask

task automatic test_btb_bubble();
  int              segments;
  longint unsigned measure_from;
  int unsigned     gap;
  int unsigned     taken_seen;
  int unsigned     worst;
  int unsigned     best;
  int unsigned     misses;
  bit              covered[64];
  int              covered_count;
  int unsigned     addr;
  bundle_desc      b;
  segments = 64;
  build_ring(segments, 1'b1);
  use_core_defaults();
  bring_up(prog);

  // three laps to train the BTB and gshare, then two measured laps
  run_until_checked(3 * prog.bundles.size());
  measure_from = u_core.cycle;
  misses = u_core.mispredicts;
  run_until_checked(5 * prog.bundles.size());
  misses = u_core.mispredicts - misses;
  stop_core();

  taken_seen = 0;
  worst = 0;
  best = '1;
  covered_count = 0;
  foreach (covered[i]) covered[i] = 1'b0;
  for (int i = deliver_at_or_after(measure_from); i >= 0 && i + 1 < u_core.deliver_log.size(); i++) begin
    addr = u_core.deliver_log[i].addr;
    if (!prog.at.exists(addr)) continue;
    b = prog.at[addr];
    if (b.ctrl == CTRL_NONE) continue;
    if (u_core.deliver_log[i+1].addr != b.target_addr) continue;
    gap = 32'(u_core.deliver_log[i+1].cycle - u_core.deliver_log[i].cycle);
    taken_seen++;
    if (gap > worst) worst = gap;
    if (gap < best) best = gap;
    if (!covered[8 * ((packet_offset(addr) + b.len() - 1) % 8) + packet_offset(b.target_addr)]) begin
      covered[8 * ((packet_offset(addr) + b.len() - 1) % 8) + packet_offset(b.target_addr)] = 1'b1;
      covered_count++;
    end
  end
  tb_measure("btb_bubble_taken_transfers", $sformatf("%0d", taken_seen));
  tb_measure("btb_bubble_bubbles_min", $sformatf("%0d", best - 1));
  tb_measure("btb_bubble_bubbles_max", $sformatf("%0d", worst - 1));
  tb_measure("btb_bubble_alignment_pairs", $sformatf("%0d", covered_count));
  tb_measure("btb_bubble_mispredicts_after_training", $sformatf("%0d", misses));
  if (taken_seen == 0) tb_fail("no taken transfer measured");
  if (covered_count != 64) tb_fail($sformatf("only %0d of 64 alignment pairs measured", covered_count));
  if (misses != 0) tb_fail($sformatf("%0d mispredicts after training", misses));
  if (worst != 2 || best != 2) begin
    tb_fail($sformatf("taken transfers cost %0d..%0d bubbles, not exactly one", best - 1, worst - 1));
  end
endtask

// static timing

task automatic static_phase(input string label, input bit use_region, input int ready_percent,
                            input int interrupt_permille, input int bundles,
                            input int resolve_min = 1, input int resolve_max = 0,
                            input bit loader_busy = 1'b0);
  gen_cfg      cfg;
  int unsigned loader_first;
  cfg = default_cfg();
  cfg.main_bundles = 160;
  cfg.pct_wait = 2;
  cfg.pct_indirect = 2;
  cfg.pct_illegal = (interrupt_permille != 0) ? 1 : 0;
  prog = new();
  prog.build(cfg, TCM_BASE + 32'h800 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.ready_percent = ready_percent;
  u_core.resolve_min = resolve_min;
  u_core.resolve_max = (resolve_max != 0) ? resolve_max : (ready_percent < 100) ? 6 : 2;
  u_core.interrupt_permille = interrupt_permille;
  u_core.wake_max = 6;
  if (interrupt_permille != 0) begin
    u_core.fault_resume_next = 1'b1;
    u_core.again_permille = 4;
    u_core.completed_redirect_permille = 4;
    u_core.interrupt_anywhere_percent = 30;
    u_core.spurious_wake_permille = 2;
  end
  bring_up(prog, !use_region, 1'b0);
  if (use_region) begin
    bit done;
    u_q.request(done);
    write_region(0, prog.base & ~32'hFFF, prog.limit + 64, 1'b1, 1'b1);
    check_apb("static region");
    u_q.exit(done);
    if (!done) tb_fail("Q-Channel exit not acknowledged");
  end
  u_core.timing_check = 1'b1;
  boot_at(prog.entry);

  // loader writes into the upper half of the bank being fetched: fetch keeps every cycle
  if (loader_busy) begin
    loader_first = (prog.limit + 32'h2FF) & ~32'hFF;
    if (loader_first + 32'h200 > TCM_BASE + TCM_BANK_BYTES) tb_fail("no room for loader traffic behind the program");
    loader_shadow.delete();
    traffic_stop = 1'b0;
    traffic_done = 1'b0;
    fork
      begin
        loader_traffic(loader_first, TCM_BASE + TCM_BANK_BYTES - 1, 100000, 30);
        traffic_done = 1'b1;
      end
    join_none
  end
  run_until_checked(bundles);
  stop_core();
  if (loader_busy) begin
    // the burst under way finishes first, AXI allows no other way out
    traffic_stop = 1'b1;
    wait (traffic_done);
    traffic_stop = 1'b0;
    loader_check_shadow(loader_first, TCM_BASE + TCM_BANK_BYTES - 1);
    tb_measure($sformatf("static_timing_%s_loader_beats", label), $sformatf("%0d", u_loader.total_write_beats));
  end
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  tb_measure($sformatf("static_timing_%s_bundles", label), $sformatf("%0d", u_core.checked));
  tb_measure($sformatf("static_timing_%s_cycles_checked", label),
             $sformatf("%0d", u_core.cycle - u_core.deliver_log[0].cycle));
  tb_measure($sformatf("static_timing_%s_redirects", label),
             $sformatf("%0d", u_core.mispredicts + u_core.interrupts));
endtask

task automatic test_static_timing();
  static_phase("static_all_ready", 1'b0, 100, 0, 1500);
  static_phase("static_all_backpressure", 1'b0, 60, 3, 1500);
  static_phase("region_backpressure", 1'b1, 80, 2, 1500);
  static_phase("inflight_limit", 1'b0, 100, 0, 1000, 20, 40);
  if (u_core.max_pending != INFLIGHT_LIMIT) begin
    tb_fail($sformatf("static inflight phase reached %0d unresolved bundles, not %0d", u_core.max_pending,
                      INFLIGHT_LIMIT));
  end
  static_phase("loader_same_bank", 1'b0, 80, 2, 1500, 1, 0, 1'b1);

  // after the phases above, so their seeds keep their programs
  reg_static_boundary_phase("page_boundary_ready", 100, 0, 1500);
  reg_static_boundary_phase("page_boundary_backpressure", 70, 2, 1500);
endtask

// delivery stops at 16 unresolved bundles and goes on as they resolve

task automatic test_inflight_limit();
  gen_cfg cfg;
  cfg = default_cfg();
  prog = new();
  prog.build(cfg, TCM_BASE + 32'h900 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.resolve_min = 16;
  u_core.resolve_max = 60;
  u_core.ready_percent = 90;
  u_core.interrupt_permille = 1;
  bring_up(prog);
  run_until_checked(2000);
  stop_core();
  tb_measure("inflight_limit_max_unresolved", $sformatf("%0d", u_core.max_pending));
  if (u_core.max_pending != INFLIGHT_LIMIT) begin
    tb_fail($sformatf("at most %0d bundles were unresolved, the test wants the limit of %0d reached",
                      u_core.max_pending, INFLIGHT_LIMIT));
  end
endtask

// random programs where the first 4 KiB page runs in static mode and the rest in dynamic mode

task automatic test_random_mixed();
  gen_cfg cfg;
  bit     done;
  cfg = default_cfg();
  cfg.main_bundles = rng_range(300, 500);
  cfg.functions = rng_range(2, 6);
  cfg.pct_wait = 1;
  prog = new();
  prog.build(cfg, TCM_BASE + 32'h2800 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.ready_percent = rng_range(50, 100);
  u_core.resolve_max = rng_range(2, 10);
  u_core.interrupt_permille = 2;
  u_core.again_permille = 4;
  u_core.completed_redirect_permille = 4;
  u_core.wake_max = 12;
  u_core.interrupt_anywhere_percent = 30;
  u_core.spurious_wake_permille = 1;
  bring_up(prog, 1'b0, 1'b0);
  u_q.request(done);
  write_region(rng_range(0, 3), TCM_BASE + 32'h2000, TCM_BASE + 32'h2FFF, 1'b1, 1'b1);
  check_apb("static region");
  u_q.exit(done);
  boot_at(prog.entry);
  run_until_checked(4000);
  stop_core();
  tb_measure("random_mixed_bundles", $sformatf("%0d", u_core.checked));
  tb_measure("random_mixed_mispredicts", $sformatf("%0d", u_core.mispredicts));
endtask

// random dynamic

task automatic test_random_dynamic();
  gen_cfg      cfg;
  int unsigned start;
  cfg = default_cfg();
  cfg.main_bundles = rng_range(100, 400);
  cfg.functions = rng_range(1, 12);
  cfg.pct_call = rng_range(2, 8);
  cfg.pct_wait = 2;
  cfg.pct_illegal = rng_chance(50) ? 1 : 0;
  cfg.pct_branch = rng_range(8, 20);
  prog = new();
  case (rng_range(0, 3))
    0: start = TCM_BASE + 32'h400;
    1: start = BANK1 + 32'h400;
    // across the bank boundary
    2: start = BANK1 - 32'h800;
    default: start = TCM_BASE + 32'h0;
  endcase
  prog.build(cfg, start + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.ready_percent = rng_chance(20) ? rng_range(5, 30) : rng_range(40, 100);
  u_core.resolve_min = 1;
  u_core.resolve_max = rng_range(2, 12);
  u_core.interrupt_permille = 3;
  u_core.again_permille = 6;
  u_core.completed_redirect_permille = 6;
  u_core.wake_max = 20;
  u_core.train_percent = rng_range(70, 100);
  u_core.fault_resume_next = 1'b1;
  u_core.interrupt_anywhere_percent = 30;
  u_core.spurious_wake_permille = rng_range(0, 3);
  bring_up(prog);
  run_until_checked(4000);
  stop_core();
  tb_measure("random_dynamic_bundles", $sformatf("%0d", u_core.checked));
  tb_measure("random_dynamic_mispredicts", $sformatf("%0d", u_core.mispredicts));
  tb_measure("random_dynamic_interrupts", $sformatf("%0d", u_core.interrupts));
  tb_measure("random_dynamic_reexecutes", $sformatf("%0d", u_core.agains));
  tb_measure("random_dynamic_completed_redirects", $sformatf("%0d", u_core.completed_redirects));
  tb_measure("random_dynamic_wrong_path_bundles", $sformatf("%0d", u_core.wrong_path_bundles));
  tb_measure("random_dynamic_wakes", $sformatf("%0d", u_core.wakes));
  tb_measure("random_dynamic_faults", $sformatf("%0d", u_core.faults));
  tb_measure("random_dynamic_start", $sformatf("0x%08h", prog.entry));

  // after the run above, so the seed keeps its program
  reg_dynamic_boundary_phase();
endtask

// loader

task automatic loader_phase(input bit same_bank);
  gen_cfg          cfg;
  int unsigned     first;
  int unsigned     last;
  longint unsigned started;
  longint unsigned ended;
  int              pairs;
  longint unsigned cycles;
  int unsigned     worst;
  int              from;
  int              to;
  bit              traffic_done;
  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h200 + 2 * rng_range(0, 7), 300);
  use_core_defaults();
  bring_up(prog);
  run_until_checked(50);

  if (same_bank) begin
    first = TCM_BASE + TCM_BANK_BYTES / 2;
    last = TCM_BASE + TCM_BANK_BYTES - 1;
  end else begin
    first = BANK1;
    last = BANK1 + TCM_BANK_BYTES - 1;
  end
  loader_shadow.delete();
  u_loader.total_write_cycles = 0;
  u_loader.total_write_beats = 0;
  started = u_core.cycle;
  traffic_done = 1'b0;
  fork
    begin
      loader_traffic(first, last, 60, 30);
      traffic_done = 1'b1;
    end
  join_none

  // same bank: fetch keeps priority, so the loader can only finish once fetch stops
  if (same_bank) begin
    repeat (1500) @(posedge clk);
    ended = u_core.cycle;
    stop_core();
    wait (traffic_done);
  end else begin
    wait (traffic_done);
    ended = u_core.cycle;
    stop_core();
  end

  from = deliver_at_or_after(started);
  to = deliver_at_or_after(ended);
  if (to < 0) to = u_core.deliver_log.size() - 1;
  sequential_rate(from, to, pairs, cycles, worst);
  tb_measure($sformatf("%s_fetch_bundles_per_cycle", name), ratio(pairs, cycles));
  tb_measure($sformatf("%s_loader_cycles_per_beat", name),
             ratio(int'(u_loader.total_write_cycles), u_loader.total_write_beats));
  if (pairs < 100) tb_fail($sformatf("only %0d sequential pairs while the loader ran", pairs));
  if (cycles != longint'(pairs)) begin
    tb_fail($sformatf("fetch lost %0d cycles while the loader wrote", cycles - longint'(pairs)));
  end
  loader_check_shadow(first, last);
endtask

task automatic test_loader_other_bank();
  loader_phase(1'b0);
endtask

task automatic test_loader_same_bank();
  loader_phase(1'b1);
endtask

// loader slave error responses and narrow beats

task automatic loader_write_expect(input string label, input logic [31:0] addr, input logic [2:0] size,
                                   input logic [1:0] burst, input int beats, input logic [1:0] exp_resp,
                                   input bit outside_ok);
  logic [63:0] data[$];
  logic [7:0]  strb[$];
  logic [1:0]  resp;
  int unsigned bytes;
  logic [31:0] beat;
  bit          legal;
  bytes = 1 << size;
  legal = (exp_resp == 2'b00) || outside_ok;
  for (int n = 0; n < beats; n++) begin
    data.push_back({rng32(), rng32()});
    // lanes of an INCR beat of this size
    beat = ((addr & ~(bytes - 1)) + bytes * n);
    strb.push_back(8'(((1 << bytes) - 1) << (beat & 7)));
    if (legal && (burst == 2'b01)) begin
      for (int b = 0; b < int'(bytes); b++) begin
        if ((beat + b) >= TCM_BASE && (beat + b) < TCM_BASE + TCM_BYTES) begin
          loader_shadow[beat + b] = data[n][8 * ((beat + b) & 7) +: 8];
        end
      end
    end
  end
  u_loader.write_burst_ext(addr, size, burst, data, strb, resp);
  tb_measure($sformatf("loader_errors_%s_bresp", label), $sformatf("%0d", resp));
  if (resp !== exp_resp) tb_fail($sformatf("loader %s: BRESP %0d, expected %0d", label, resp, exp_resp));
endtask

task automatic loader_read_expect(input string label, input logic [31:0] addr, input logic [2:0] size,
                                  input logic [1:0] burst, input int beats, input logic [1:0] exp_resp);
  logic [63:0] data[$];
  logic [1:0]  resp;
  u_loader.read_burst_ext(addr, beats, size, burst, data, resp);
  tb_measure($sformatf("loader_errors_%s_rresp", label), $sformatf("%0d", resp));
  if (u_loader.read_resps.size() != beats) tb_fail($sformatf("loader %s: %0d beats returned", label,
                                                             u_loader.read_resps.size()));
  foreach (u_loader.read_resps[i]) begin
    if (u_loader.read_resps[i] !== exp_resp) begin
      tb_fail($sformatf("loader %s: RRESP %0d on beat %0d, expected %0d", label, u_loader.read_resps[i], i,
                        exp_resp));
    end
  end
endtask

task automatic test_loader_errors();
  logic [31:0] scratch;
  logic [7:0]  bytes[int unsigned];
  u_core.active = 1'b0;
  u_q.set_request(1'b0);
  reset_dut(8);
  new_model();
  loader_shadow.delete();

  // known contents first
  scratch = BANK1 + 32'h800;
  for (int unsigned a = scratch; a < scratch + 256; a++) bytes[a] = 8'(rng32());
  loader_write_bytes(scratch, scratch + 255, bytes, 1'b0);

  // refused bursts change nothing
  loader_write_expect("fixed", scratch, 3'd3, 2'b00, 2, 2'b10, 1'b0);
  loader_write_expect("reserved_burst", scratch + 16, 3'd3, 2'b11, 1, 2'b10, 1'b0);
  loader_write_expect("wrap3", scratch + 32, 3'd3, 2'b10, 3, 2'b10, 1'b0);
  loader_write_expect("wrap_unaligned", scratch + 44, 3'd3, 2'b10, 4, 2'b10, 1'b0);
  loader_write_expect("size16", scratch + 64, 3'd4, 2'b01, 1, 2'b10, 1'b0);

  // narrow beats
  loader_write_expect("narrow32", scratch + 96, 3'd2, 2'b01, 5, 2'b00, 1'b0);
  loader_write_expect("narrow16", scratch + 130, 3'd1, 2'b01, 7, 2'b00, 1'b0);
  loader_write_expect("narrow8", scratch + 161, 3'd0, 2'b01, 9, 2'b00, 1'b0);

  // a burst that runs off the end of the TCM: the beat inside is written
  loader_write_expect("off_end", TCM_BASE + TCM_BYTES - 8, 3'd3, 2'b01, 2, 2'b10, 1'b1);

  // reads
  loader_read_expect("read_fixed", scratch, 3'd3, 2'b00, 2, 2'b10);
  loader_read_expect("read_wrap3", scratch, 3'd3, 2'b10, 3, 2'b10);
  loader_read_expect("read_outside", (TCM_BASE == 0) ? 32'h4000_0000 : 32'h0, 3'd3, 2'b01, 2, 2'b10);
  loader_read_expect("read_ok", scratch, 3'd3, 2'b10, 4, 2'b00);

  loader_check_shadow(scratch, scratch + 255);
  loader_check_shadow(TCM_BASE + TCM_BYTES - 32, TCM_BASE + TCM_BYTES - 1);
endtask

// reset in mid-traffic

task automatic test_reset_mid_traffic();
  gen_cfg          cfg;
  code_image       first_prog;
  code_image       second_prog;
  logic [31:0]     data;
  bit              slverr;
  logic [63:0]     read_data[$];
  logic [63:0]     write_data[$];
  logic [7:0]      write_strb[$];
  logic [1:0]      write_resp;
  logic [1:0]      read_resp;
  bit              done;
  longint unsigned released;
  logic [31:0]     scratch;
  int              first_present;
  longint unsigned present_cycles;
  longint unsigned expected_cycles;

  // two programs: one with compressed slots before the reset, one without after it, because
  // the dictionary is not defined after reset
  cfg = default_cfg();
  cfg.main_bundles = 200;
  cfg.pct_wait = 0;
  first_prog = new();
  first_prog.build(cfg, TCM_BASE + 32'h200);
  cfg = default_cfg();
  cfg.decomp_en = 1'b0;
  cfg.main_bundles = 150;
  second_prog = new();
  second_prog.build(cfg, TCM_BASE + TCM_BANK_BYTES / 2);

  prog = first_prog;
  use_core_defaults();
  u_core.ready_percent = 70;
  u_core.resolve_max = 6;
  u_core.interrupt_permille = 2;
  bring_up(first_prog, 1'b0, 1'b0);
  load_program(second_prog);
  boot_at(first_prog.entry);
  run_until_checked(100);

  // traffic on every port, then reset at a random point
  loader_shadow.delete();
  fork
    loader_traffic(BANK1, BANK1 + TCM_BANK_BYTES / 2 - 1, 1000, 30);
    forever begin
      u_apb.read(REG_STATUS, data, slverr);
      u_apb.read(REG_ID, data, slverr);
    end
  join_none
  repeat (rng_range(100, 600)) @(posedge clk);
  @(negedge clk);
  reset_check_first = 1'b1;
  rst_n = 1'b0;
  $display("reset_mid_traffic: reset from cycle %0d", u_core.cycle + 1);
  u_core.watchdog_en = 1'b0;
  disable fork;
  u_loader.idle();
  u_apb.busy = 1'b0;
  u_apb.idle();
  u_q.set_request(1'b0);
  repeat (rng_range(1, 5)) @(posedge clk);

  // Release, with an access on every port in the first cycle: the bus masters drive at the
  // falling edge of that cycle, and the redirect is forced at the same edge. The TCM is zeroed
  // in the first R cycles, so the loader takes its addresses in cycle R, its read returns zero,
  // and the redirect's first bundle, a zero bundle, is presented in cycle R+3.
  u_core.prog = second_prog;
  prog = second_prog;
  u_core.fault_target = second_prog.entry;
  model.clear_stacks();
  model.ecc_reset();
  rst_n <= 1'b1;
  scratch = BANK1 + TCM_BANK_BYTES / 2 + 8 * rng_range(0, 64);
  write_data.delete();
  write_strb.delete();
  write_data.push_back({rng32(), rng32()});
  write_strb.push_back(8'hFF);
  fork
    u_apb.read_expect(REG_ID, 32'h4753_4901, 1'b0);
    u_loader.write_burst(scratch, 1'b0, write_data, write_strb, write_resp);
    u_loader.read_burst(second_prog.entry & ~32'h7, 1, 1'b0, read_data, read_resp);
    u_q.exit(done);
    begin
      @(negedge clk);
      released = u_core.cycle + 1;
      $display("reset_mid_traffic: first cycle after reset %0d", released);
      u_core.force_redirect(second_prog.entry);
    end
  join
  check_apb("first cycle after reset");
  if (write_resp != 2'b00) tb_fail("loader write in the first cycle after reset failed");
  if (read_resp != 2'b00) tb_fail("loader read in the first cycle after reset failed");
  if (read_data[0] !== 64'd0) begin
    tb_fail($sformatf("loader read in the first cycle after reset returned 0x%016h, not the zero of the initialization",
                      read_data[0]));
  end
  if (!done) tb_fail("Q-Channel exit in the first cycle after reset not acknowledged");
  tb_measure("reset_mid_traffic_qaccept_rise_cycles", $sformatf("%0d", u_q.last_cycles - 1));
  if (u_q.last_cycles - 1 != 3) begin
    tb_fail($sformatf("o_qaccept_n rose %0d cycles after i_qreq_n, not 3", u_q.last_cycles - 1));
  end

  // the first bundle after the initialization
  first_present = -1;
  while (first_present < 0) begin
    @(posedge clk);
    foreach (u_core.present_log[i]) begin
      if (u_core.present_log[i].cycle >= released) begin
        first_present = i;
        break;
      end
    end
    if (u_core.cycle > released + INIT_ROWS + 40) tb_fail("no bundle presented after the initialization");
  end
  present_cycles = u_core.present_log[first_present].cycle - released;
  tb_measure("reset_mid_traffic_first_bundle_cycles", $sformatf("%0d", present_cycles));

  // The decode model's random interrupts stay on, so a redirect sampled in cycle t near the end
  // of the initialization moves the earliest cut from R+1 to t+2.
  expected_cycles = INIT_ROWS + 3;
  foreach (u_core.redirect_log[i]) begin
    if (u_core.redirect_log[i].cycle >= released &&
        u_core.redirect_log[i].cycle < u_core.present_log[first_present].cycle &&
        u_core.redirect_log[i].cycle - released + 4 > expected_cycles) begin
      expected_cycles = u_core.redirect_log[i].cycle - released + 4;
    end
  end
  if (present_cycles != expected_cycles) begin
    tb_fail($sformatf("first bundle after reset presented %0d cycles after the release, expected %0d",
                      present_cycles, expected_cycles));
  end

  // the second program loaded again, and the stream after reset
  stop_core();
  load_program(second_prog);
  u_core.calls.delete();
  boot_at(second_prog.entry);
  run_until_checked(u_core.checked + 600);
  stop_core();
  u_loader.read_burst(scratch, 1, 1'b0, read_data, read_resp);
  if (read_data[0] !== write_data[0]) tb_fail("loader write in the first cycle after reset lost");
  tb_measure("reset_mid_traffic_bundles_after_reset", $sformatf("%0d", u_core.checked));
endtask

// registers

task automatic check_regs_reset();
  u_apb.read_expect(REG_ID, 32'h4753_4901, 1'b0);
  u_apb.read_expect(REG_BUILD, {16'(TCM_BANK_BYTES / 1024), 13'd0, XIP_EN, DECOMP_EN, KEYSTREAM_EN}, 1'b0);
  u_apb.read_expect(REG_CTRL, 32'h0000_0006, 1'b0);
  u_apb.read_expect(REG_STATUS, 32'h0000_0003, 1'b0);
  u_apb.read_expect(REG_FAULT_ADDR, 32'd0, 1'b0);
  u_apb.read_expect(REG_FAULT_INFO, 32'd0, 1'b0);
  for (int n = 0; n < 4; n++) begin
    for (int w = 0; w < 4; w++) u_apb.read_expect(REG_REGION + 12'(16 * n + 4 * w), 32'd0, 1'b0);
  end
  u_apb.read_expect(REG_CACHE_LOCK, 32'd0, 1'b0);
  u_apb.read_expect(REG_CACHE_INV, 32'd0, 1'b0);
  u_apb.read_expect(REG_CACHE_STATUS, 32'd0, 1'b0);
  u_apb.read_expect(REG_KEY_STATUS, 32'd0, 1'b0);
  u_apb.read_expect(REG_KEY_ZEROIZE, 32'd0, 1'b0);
  for (int w = 0; w < 3; w++) begin
    u_apb.read_expect(REG_KEY0 + 12'(4 * w), 32'd0, 1'b0);
    u_apb.read_expect(REG_KEY1 + 12'(4 * w), 32'd0, 1'b0);
  end
  check_ecc_reset();
endtask

// ECC registers at their reset values. INIT_BUSY is left out, because a read in the first
// cycles after a reset still sees the initialization, and so are SCRUB_PASS and PASSES, because
// the scrubber runs from reset and a short bank can see a pass within the test.
task automatic check_ecc_reset();
  u_apb.read_expect(REG_ECC_CTRL, 32'h0000_0903, 1'b0);
  u_apb.read_expect(REG_ECC_STATUS, 32'd0, 1'b0, 32'h0000_000F);
  u_apb.read_expect(REG_ECC_CE_COUNT, 32'd0, 1'b0);
  u_apb.read_expect(REG_ECC_UE_ADDR, 32'd0, 1'b0);
  u_apb.read_expect(REG_ECC_INJECT, 32'd0, 1'b0);
  u_apb.read_expect(REG_IRQ_ENABLE, 32'd0, 1'b0);
endtask

task automatic region_writes(input bit expect_error, input int salt);
  logic [31:0] values[4];
  logic [31:0] masks[4];
  logic [31:0] previous[16];
  bit          slverr;
  masks[0] = 32'hFFFF_F000;
  masks[1] = 32'hFFFF_F000;
  masks[2] = 32'h0000_000F;
  masks[3] = 32'hFFFF_FFFF;
  for (int n = 0; n < 4; n++) begin
    for (int w = 0; w < 4; w++) u_apb.read(REG_REGION + 12'(16 * n + 4 * w), previous[4 * n + w], slverr);
  end
  for (int n = 0; n < 4; n++) begin
    values[0] = 32'h8000_0000 + 32'(n + salt) * 32'h0010_1000;
    values[1] = values[0] + 32'h0000_3000;
    // attributes stay disabled so the running program keeps its mode
    values[2] = 32'h0000_000E;
    values[3] = rng32();
    for (int w = 0; w < 4; w++) u_apb.write_expect(REG_REGION + 12'(16 * n + 4 * w), values[w], expect_error);
    for (int w = 0; w < 4; w++) begin
      u_apb.read_expect(REG_REGION + 12'(16 * n + 4 * w), expect_error ? previous[4 * n + w] : values[w],
                        1'b0, masks[w]);
    end
  end
endtask

task automatic dict_writes(input bit expect_error);
  logic [31:0] word;
  logic [31:0] previous;
  bit          slverr;
  int          index;
  for (int i = 0; i < 8; i++) begin
    index = rng_range(0, 255);
    word = rng32();
    u_apb.read(REG_DICT + 12'(4 * index), previous, slverr);
    u_apb.write_expect(REG_DICT + 12'(4 * index), word, DECOMP_EN ? expect_error : 1'b0);
    if (!DECOMP_EN) begin
      u_apb.read_expect(REG_DICT + 12'(4 * index), 32'd0, 1'b0);
    end else if (expect_error) begin
      u_apb.read_expect(REG_DICT + 12'(4 * index), previous, 1'b0);
    end else begin
      u_apb.read_expect(REG_DICT + 12'(4 * index), word, 1'b0);
      prog.dict[index] = word;
      model.write_dict(index, word);
    end
  end
endtask

task automatic test_regs();
  gen_cfg            cfg;
  bit                done;
  logic [11:0]       unmapped[$];
  bundle_desc        sleeper;
  int                sleep_index;

  // a short program that parks on a sleep bundle
  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h200, 600);
  sleep_index = 580;
  prog.bundles[sleep_index].wait_kind = WAIT_SLEEP;
  prog.encode_all();

  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.active = 1'b0;
  u_q.set_request(1'b0);
  reset_dut(8);
  new_model();
  u_core.prog = prog;

  // reset values
  check_regs_reset();
  check_apb("reset values");

  // access types
  u_apb.write_expect(REG_ID, 32'hFFFF_FFFF, 1'b1);
  u_apb.read_expect(REG_ID, 32'h4753_4901, 1'b0);
  u_apb.write_expect(REG_BUILD, 32'd0, 1'b1);
  u_apb.write_expect(REG_STATUS, 32'hFFFF_FFFF, 1'b1);
  u_apb.write_expect(REG_FAULT_ADDR, 32'hFFFF_FFFF, 1'b1);
  u_apb.read_expect(REG_FAULT_ADDR, 32'd0, 1'b0);
  u_apb.write_expect(REG_FAULT_INFO, 32'h8000_0007, 1'b0);
  u_apb.read_expect(REG_FAULT_INFO, 32'd0, 1'b0);
  u_apb.write_expect(REG_CTRL, 32'hFFFF_FFFF, 1'b0);
  u_apb.read_expect(REG_CTRL, 32'h0000_0007, 1'b0);
  u_apb.write_expect(REG_CTRL, 32'h0000_0000, 1'b0);
  u_apb.read_expect(REG_CTRL, 32'h0000_0000, 1'b0);
  u_apb.write_expect(REG_CTRL, 32'h0000_0001, 1'b1, 4'b0001);
  u_apb.write_expect(REG_CTRL, 32'h0000_0001, 1'b1, 4'b0111);
  u_apb.read_expect(REG_CTRL, 32'h0000_0000, 1'b0);
  u_apb.write_expect(REG_CTRL, 32'h0000_0006, 1'b0);

  // cache and key registers, which read zero where the build removes their unit
  reg_unit_regs_quick();

  // unmapped offsets
  unmapped = '{12'h001, 12'h00A, 12'h403, 12'h018, 12'h01C, 12'h06C, 12'h07C, 12'h0A0, 12'h100,
               12'h200, 12'h3FC, 12'h0FC};
  foreach (unmapped[i]) begin
    u_apb.read_expect(unmapped[i], 32'd0, 1'b1);
    u_apb.write_expect(unmapped[i], 32'hFFFF_FFFF, 1'b1);
  end
  check_apb("access types");

  // stopped and held after reset: region and dictionary writes work
  region_writes(1'b0, 0);
  dict_writes(1'b0);
  check_apb("writes while stopped and held");

  // running Q-Channel, still held: refused
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  tb_measure("regs_qaccept_rise_cycles", $sformatf("%0d", u_q.last_cycles - 1));
  if (u_q.last_cycles - 1 != 3) tb_fail($sformatf("o_qaccept_n rose %0d cycles after i_qreq_n, not 3", u_q.last_cycles - 1));
  u_apb.read_expect(REG_STATUS, 32'h0000_0001, 1'b0, 32'h0000_0007);
  region_writes(1'b1, 1);
  dict_writes(1'b1);
  check_apb("writes while running and held");

  // stopped again, then load and boot: not held any more, so refused
  u_q.request(done);
  if (!done) tb_fail("Q-Channel request not accepted");
  tb_measure("regs_qaccept_fall_cycles", $sformatf("%0d", u_q.last_cycles - 1));
  if (u_q.last_cycles - 1 != 3) begin
    tb_fail($sformatf("o_qaccept_n fell %0d cycles after i_qreq_n with no read outstanding, not 3",
                      u_q.last_cycles - 1));
  end
  for (int i = 0; i < 4; i++) begin
    u_apb.write_expect(REG_REGION + 12'(16 * i + 8), 32'd0, 1'b0);
    model.set_region(i, 20'd0, 20'd0, 1'b0, 1'b0, 1'b0, 1'b0, 32'd0);
  end
  load_program(prog);
  write_dictionary(prog);
  boot_at(prog.entry);
  u_core.watchdog_en = 1'b0;
  repeat (3) @(posedge clk);
  u_apb.read_expect(REG_STATUS, 32'h0000_0002, 1'b0, 32'h0000_0007);
  region_writes(1'b1, 2);
  dict_writes(1'b1);
  u_apb.read_expect(REG_STATUS, 32'h0000_0002, 1'b0, 32'h0000_0007);
  if (u_core.checked >= sleep_index) tb_fail("the program reached its sleep bundle too early");
  check_apb("writes while stopped and running");

  // parked on the sleep bundle with the Q-Channel stopped: accepted
  sleeper = prog.bundles[sleep_index];
  while (u_core.checked < sleep_index + 1) @(posedge clk);
  repeat (10) @(posedge clk);
  u_apb.read_expect(REG_STATUS, 32'h0000_0007, 1'b0, 32'h0000_0007);
  region_writes(1'b0, 3);
  dict_writes(1'b0);
  check_apb("writes while parked and stopped");

  // wake, and the stream goes on with the new dictionary words
  for (int i = 0; i < 4; i++) begin
    u_apb.write_expect(REG_REGION + 12'(16 * i + 8), 32'd0, 1'b0);
    model.set_region(i, 20'd0, 20'd0, 1'b0, 1'b0, 1'b0, 1'b0, 32'd0);
  end
  u_core.pulse_wake();
  u_core.watchdog_en = 1'b1;
  run_until_checked(sleep_index + 20);
  stop_core();
  check_apb("after wake");
endtask

// illegal encodings and fetch faults

function automatic bundle_desc illegal_bundle(int kind, int unsigned addr);
  bundle_desc b;
  int         len;
  b = new();
  b.addr = addr;
  b.decode = 2'(rng32());
  b.raw_header_valid = 1'b1;
  case (kind)
    0: begin
      b.slots = 2;
      b.cmask = 4'b0000;
      b.raw_header = make_header(2, 4'b0000, CTRL_RSVD, WAIT_NONE, 1'b0, 2'd0, b.decode);
    end
    1: begin
      b.slots = 1;
      b.cmask = 4'b0000;
      b.raw_header = make_header(1, 4'b0000, CTRL_NONE, WAIT_RSVD, 1'b0, 2'd0, b.decode);
    end
    2: begin
      b.slots = 1;
      b.cmask = 4'b0000;
      b.raw_header = make_header(1, 4'b0010, CTRL_NONE, WAIT_NONE, 1'b0, 2'd0, b.decode);
    end
    3: begin
      b.slots = 2;
      b.cmask = 4'b0010;
      b.raw_header = make_header(2, 4'b0010, CTRL_JUMP, WAIT_NONE, 1'b1, 2'd0, b.decode);
      if (!DECOMP_EN) b.cmask = 4'b0000;
    end
    4: begin
      b.slots = 1;
      b.cmask = 4'b0000;
      b.raw_header = make_header(1, 4'b0000, CTRL_BRANCH, WAIT_SLEEP, 1'b0, 2'd0, b.decode);
    end
    5: begin
      b.slots = 2;
      b.cmask = 4'b0000;
      b.raw_header = make_header(2, 4'b0000, CTRL_NONE, WAIT_NONE, 1'b1, 2'd0, b.decode);
    end
    6: begin
      b.slots = 1;
      b.cmask = 4'b0000;
      b.raw_header = make_header(1, 4'b0000, CTRL_RETURN, WAIT_NONE, 1'b1, 2'd0, b.decode);
    end
    7: begin
      b.slots = 1;
      b.cmask = 4'b0000;
      b.raw_header = make_header(1, 4'b0000, CTRL_NONE, WAIT_NONE, 1'b0, 2'd1, b.decode);
    end
    8: begin
      b.slots = 1;
      b.cmask = 4'b0000;
      b.raw_header = make_header(1, 4'b0000, CTRL_LOOP, WAIT_NONE, 1'b0, 2'd2, b.decode);
      b.raw_last_valid = 1'b1;
      b.raw_last = {5'd0, 1'b0, 10'd4, 16'd2};
    end
    9: begin
      b.slots = 1;
      b.cmask = 4'b0000;
      b.raw_header = make_header(1, 4'b0000, CTRL_LOOP, WAIT_NONE, 1'b0, 2'd0, b.decode);
      b.raw_last_valid = 1'b1;
      b.raw_last = {5'b10100, 1'b0, 10'd4, 16'd2};
    end
    10: begin
      b.slots = 1;
      b.cmask = 4'b0000;
      b.raw_header = make_header(1, 4'b0000, CTRL_INDIRECT, WAIT_FRAME, 1'b0, 2'd0, b.decode);
    end
    default: begin
      // a compressed slot in a build without the decompressor
      b.slots = 2;
      b.cmask = 4'b0000;
      b.raw_header = make_header(2, 4'b0001, CTRL_NONE, WAIT_NONE, 1'b0, 2'd0, b.decode);
    end
  endcase
  return b;
endfunction

task automatic test_illegal();
  gen_cfg      cfg;
  int          kinds;
  int unsigned addr;
  int unsigned starts[$];
  int unsigned illegal_addr[$];
  bundle_desc  b;
  bundle_desc  lead;
  int unsigned final_start;
  int unsigned external;
  int unsigned straddle;
  logic [31:0] data;
  bit          slverr;
  code_image   tail;
  logic [7:0]  tail_bytes[int unsigned];

  kinds = DECOMP_EN ? 11 : 12;
  cfg = default_cfg();
  prog = new();
  prog.base = TCM_BASE + 32'h400;
  addr = prog.base + 2 * rng_range(0, 7);

  // each case: three plain bundles, then the illegal one
  for (int k = 0; k < kinds; k++) begin
    starts.push_back(addr);
    for (int i = 0; i < 3; i++) begin
      lead = new();
      void'(prog.shape(lead, rng_range(3, 9), 1'b0, DECOMP_EN));
      if (!DECOMP_EN) void'(prog.shape(lead, 2 * rng_range(1, 4) + 1, 1'b0, 1'b0));
      lead.addr = addr;
      lead.decode = 2'(rng32());
      prog.add_placed(lead);
      addr += 2 * lead.len();
    end
    b = illegal_bundle(k, addr);
    prog.add_placed(b);
    illegal_addr.push_back(addr);
    addr += 2 * b.len() + 2 * rng_range(0, 7) + 16;
  end

  // a plain run at the end, so the last handler has somewhere to go
  final_start = addr;
  for (int i = 0; i < 12; i++) begin
    lead = new();
    void'(prog.shape(lead, DECOMP_EN ? rng_range(2, 9) : 2 * rng_range(1, 4) + 1, 1'b0, DECOMP_EN));
    lead.addr = addr;
    prog.add_placed(lead);
    addr += 2 * lead.len();
  end
  prog.main_count = prog.bundles.size();
  prog.entry = starts[0];

  // a bundle that runs off the end of the TCM, and a jump into the external window
  straddle = TCM_BASE + TCM_BYTES - 4;
  lead = new();
  void'(prog.shape(lead, 9, 1'b0, 1'b0));
  lead.addr = straddle;
  lead.decode = 2'(rng32());
  tail = new();
  tail.add_placed(lead);
  external = (TCM_BASE == 32'h0) ? 32'h4000_0000 + 2 * rng_range(0, 7) : 32'h0000_0100;

  use_core_defaults();
  // faulted bundles resolve late, so a bundle wrongly delivered after one would be seen
  u_core.resolve_min = 20;
  u_core.resolve_max = 30;
  for (int k = 1; k < kinds; k++) u_core.fault_targets.push_back(starts[k]);
  u_core.fault_targets.push_back(straddle);
  u_core.fault_targets.push_back(external);
  u_core.fault_targets.push_back(final_start);
  bring_up(prog, 1'b0, 1'b0);
  for (int unsigned a = straddle; a < TCM_BASE + TCM_BYTES; a++) tail_bytes[a] = tail.image[a];
  loader_write_bytes(straddle, TCM_BASE + TCM_BYTES - 1, tail_bytes, 1'b1);
  boot_at(prog.entry);
  while (u_core.faults < kinds + 2) @(posedge clk);
  run_until_checked(u_core.checked + 8);
  stop_core();

  // every case delivered its fault at its own address
  tb_measure("illegal_faults_delivered", $sformatf("%0d", u_core.faults));
  for (int k = 0; k < kinds; k++) begin
    if (u_core.fault_log[k].addr != illegal_addr[k]) begin
      tb_fail($sformatf("illegal case %0d: fault at 0x%08h, expected 0x%08h", k,
                        u_core.fault_log[k].addr, illegal_addr[k]));
    end
  end

  // the fault registers hold the last one, the external fetch
  u_apb.read_expect(REG_FAULT_ADDR, external, 1'b0);
  u_apb.read_expect(REG_FAULT_INFO, 32'h8000_0003, 1'b0);
  u_apb.write_expect(REG_FAULT_INFO, 32'h8000_0000, 1'b0);
  u_apb.read_expect(REG_FAULT_INFO, 32'h0000_0000, 1'b0, 32'h8000_0000);
  u_apb.read(REG_FAULT_ADDR, data, slverr);
  tb_measure("illegal_fault_addr_after_clear", $sformatf("0x%08h", data));
endtask

// wake

task automatic wake_case(input string label, input int wait_index, input int unsigned delay,
                         output int unsigned latency);
  longint unsigned delivered;
  longint unsigned woke;
  int              first;
  int unsigned     successor;
  successor = prog.bundles[wait_index + 1].addr;
  while (u_core.checked < wait_index + 1) @(posedge clk);
  delivered = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
  repeat (delay) @(posedge clk);
  if (present_after(delivered) >= 0) begin
    tb_fail($sformatf("%s: bundle 0x%08h presented while parked", label,
                      u_core.present_log[present_after(delivered)].addr));
  end
  u_core.pulse_wake();
  woke = u_core.last_wake;
  repeat (8) @(posedge clk);
  first = present_after(delivered);
  if (first < 0) tb_fail($sformatf("%s: nothing presented after the wake", label));
  if (u_core.present_log[first].addr != successor) begin
    tb_fail($sformatf("%s: 0x%08h presented after the wake, expected 0x%08h", label,
                      u_core.present_log[first].addr, successor));
  end
  latency = 32'(u_core.present_log[first].cycle - woke);
endtask

task automatic test_wake();
  gen_cfg          cfg;
  int unsigned     latency;
  int unsigned     worst;
  int unsigned     best;
  longint unsigned presented;
  int              first;
  int              wait_present;
  int              indexes[$];
  int unsigned     redirects;
  longint unsigned redirect_at;
  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h200 + 2 * rng_range(0, 7), 180);
  indexes = '{10, 25, 40, 55, 70, 85, 100, 112, 135, 160};
  foreach (indexes[i]) prog.bundles[indexes[i]].wait_kind = (i % 2 == 0) ? WAIT_SLEEP : WAIT_FRAME;
  prog.encode_all();
  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.watchdog_limit = 2000;
  bring_up(prog);

  // wakes while parked
  worst = 0;
  best = '1;
  for (int i = 0; i < 5; i++) begin
    wake_case($sformatf("wait bundle %0d", indexes[i]), indexes[i], rng_range(2, 30), latency);
    if (latency > worst) worst = latency;
    if (latency < best) best = latency;
  end
  tb_measure("wake_to_bundle_cycles_min", $sformatf("%0d", best));
  tb_measure("wake_to_bundle_cycles_max", $sformatf("%0d", worst));

  // a wake before the wait bundle is delivered is latched: the front end parks and leaves
  // again at once, presenting the successor three cycles after the wait bundle
  while (u_core.checked < indexes[5] - 8) @(posedge clk);
  u_core.pulse_wake();
  while (u_core.checked < indexes[5] + 2) @(posedge clk);
  repeat (4) @(posedge clk);
  wait_present = -1;
  foreach (u_core.present_log[i]) begin
    if (u_core.present_log[i].addr == prog.bundles[indexes[5]].addr) wait_present = i;
  end
  if (wait_present < 0 || wait_present + 1 >= u_core.present_log.size()) begin
    tb_fail("latched wake: wait bundle or successor not presented");
  end
  presented = u_core.present_log[wait_present].cycle;
  first = wait_present + 1;
  tb_measure("wake_latched_successor_cycles", $sformatf("%0d", u_core.present_log[first].cycle - presented));
  if (u_core.present_log[first].addr != prog.bundles[indexes[5] + 1].addr) begin
    tb_fail("latched wake: wrong successor");
  end
  if (u_core.present_log[first].cycle - presented != 3) begin
    tb_fail($sformatf("latched wake: successor %0d cycles after the wait bundle, expected 3",
                      u_core.present_log[first].cycle - presented));
  end

  // the last wait bundle with a normal wake
  wake_case("last wait bundle", indexes[6], 5, latency);
  if (latency > worst) worst = latency;
  if (latency < best) best = latency;

  // a latched wake is kept across a redirect that drops no wait bundle
  while (u_core.checked < indexes[6] + 3) @(posedge clk);
  u_core.pulse_wake();
  repeat (3) @(posedge clk);
  u_core.redirect(prog.bundles[indexes[6] + 4].addr);
  while (u_core.deliver_log[u_core.deliver_log.size() - 1].addr != prog.bundles[indexes[7]].addr) begin
    @(posedge clk);
  end
  repeat (10) @(posedge clk);
  wait_present = -1;
  foreach (u_core.present_log[i]) begin
    if (u_core.present_log[i].addr == prog.bundles[indexes[7]].addr) wait_present = i;
  end
  if (wait_present < 0 || wait_present + 1 >= u_core.present_log.size()) begin
    tb_fail("latched wake across a redirect: wait bundle or successor not presented");
  end
  presented = u_core.present_log[wait_present].cycle;
  first = wait_present + 1;
  tb_measure("wake_latched_across_redirect_cycles",
             $sformatf("%0d", u_core.present_log[first].cycle - presented));
  if (u_core.present_log[first].cycle - presented != 3) begin
    tb_fail($sformatf("latched wake across a redirect: successor %0d cycles after the wait bundle, expected 3",
                      u_core.present_log[first].cycle - presented));
  end

  // the same across a redirect tied to a bundle delivered before the wake, which drops no wait
  // bundle either
  u_core.resolve_min = 12;
  u_core.resolve_max = 12;
  while (u_core.checked < indexes[8] - 14) @(posedge clk);
  u_core.pulse_wake();
  u_core.completed_redirect_permille = 1000;
  redirects = u_core.completed_redirects;
  while (u_core.completed_redirects == redirects) @(posedge clk);
  u_core.completed_redirect_permille = 0;
  while (u_core.deliver_log[u_core.deliver_log.size() - 1].addr != prog.bundles[indexes[8]].addr) begin
    @(posedge clk);
  end
  repeat (10) @(posedge clk);
  wait_present = -1;
  foreach (u_core.present_log[i]) begin
    if (u_core.present_log[i].addr == prog.bundles[indexes[8]].addr) wait_present = i;
  end
  if (wait_present < 0 || wait_present + 1 >= u_core.present_log.size()) begin
    tb_fail("latched wake across a resolve redirect: wait bundle or successor not presented");
  end
  presented = u_core.present_log[wait_present].cycle;
  first = wait_present + 1;
  tb_measure("wake_latched_across_resolve_redirect_cycles",
             $sformatf("%0d", u_core.present_log[first].cycle - presented));
  if (u_core.present_log[first].cycle - presented != 3) begin
    tb_fail($sformatf("latched wake across a resolve redirect: successor %0d cycles after the wait bundle, expected 3",
                      u_core.present_log[first].cycle - presented));
  end

  // a redirect that drops a wait bundle whose park used the latched wake sets the latch again,
  // so the wait bundle fetched again leaves the park at once
  u_core.resolve_min = 1;
  u_core.resolve_max = 3;
  while (u_core.checked < indexes[9] - 10) @(posedge clk);
  u_core.pulse_wake();
  u_core.hold_addr <= prog.bundles[indexes[9]].addr;
  u_core.hold_en <= 1'b1;
  while (u_core.present_log[u_core.present_log.size() - 1].addr != prog.bundles[indexes[9]].addr) begin
    @(posedge clk);
  end
  @(posedge clk);
  u_core.redirect(prog.bundles[indexes[9]].addr);
  redirect_at = u_core.last_redirect;
  u_core.hold_en <= 1'b0;
  repeat (20) @(posedge clk);
  wait_present = -1;
  foreach (u_core.present_log[i]) begin
    if (u_core.present_log[i].addr == prog.bundles[indexes[9]].addr && u_core.present_log[i].cycle > redirect_at) begin
      wait_present = i;
    end
  end
  if (wait_present < 0) tb_fail("latch restore: wait bundle not presented again after the redirect");
  if (wait_present + 1 >= u_core.present_log.size()) begin
    tb_measure("wake_latch_restored_after_drop", "no");
    tb_fail("latch restore: the wait bundle fetched again stays parked, the dropped park did not set the latch again");
  end
  presented = u_core.present_log[wait_present].cycle;
  first = wait_present + 1;
  tb_measure("wake_latch_restored_successor_cycles", $sformatf("%0d", u_core.present_log[first].cycle - presented));
  if (u_core.present_log[first].cycle - presented != 3) begin
    tb_fail($sformatf("latch restore: successor %0d cycles after the wait bundle, expected 3",
                      u_core.present_log[first].cycle - presented));
  end
  stop_core();
  if (worst != 3 || best != 3) tb_fail($sformatf("wake to bundle %0d..%0d cycles, not 3", best, worst));
endtask

// BTB hit on a block fetched straight after a redirect, with the target block arriving while the
// fetch buffer still holds the whole first block

class cold_case;
  int unsigned entry;
  int unsigned exit_addr;
  int unsigned target;
  int unsigned spin;
  int          exit_packet;
  int          leading;
  int          target_offset;
endclass

// Lengths of the bundles before the exit and of the exit itself, so the exit's last parcel lands
// in the wanted packet of the block. Returns 0 when no shape fits.
function automatic bit cold_shape(input int entry_offset, input int leading, input int exit_packet,
                                  output int lengths[$], output int exit_length);
  int total;
  for (int tries = 0; tries < 400; tries++) begin
    lengths.delete();
    total = entry_offset;
    for (int i = 0; i < leading; i++) begin
      lengths.push_back(rng_chance(70) ? 2 : 3);
      total += lengths[i];
    end
    exit_length = rng_range(3, 5);
    total += exit_length;
    if (exit_packet == 0 && total - 1 <= 7) return 1'b1;
    if (exit_packet == 1 && total - 1 >= 8 && total - 1 <= 15) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic cold_case build_cold_case(input int unsigned base, input int exit_packet,
                                             input int leading, input int target_offset);
  cold_case   c;
  bundle_desc b;
  int         lengths[$];
  int         exit_length;
  int         entry_offset;
  int unsigned addr;
  bit         found;
  c = new();
  c.exit_packet = exit_packet;
  c.leading = leading;
  c.target_offset = target_offset;

  found = 1'b0;
  for (int tries = 0; tries < 50 && !found; tries++) begin
    entry_offset = (exit_packet == 0) ? rng_range(0, 7 - 2 * leading - 3) : rng_range(0, 7);
    if (entry_offset < 0) entry_offset = 0;
    found = cold_shape(entry_offset, leading, exit_packet, lengths, exit_length);
  end
  if (!found) tb_fail($sformatf("no block shape for exit packet %0d with %0d bundles before it", exit_packet, leading));

  // the block
  c.entry = base + 2 * entry_offset;
  addr = c.entry;
  foreach (lengths[i]) begin
    b = new();
    if (!prog.shape(b, lengths[i], 1'b0, DECOMP_EN)) tb_fail("no shape for a short bundle");
    b.addr = addr;
    b.decode = 2'(rng32());
    prog.add_placed(b);
    addr += 2 * b.len();
  end
  c.exit_addr = addr;
  c.target = base + 32'h60 + 2 * target_offset;
  b = new();
  if (!prog.shape(b, exit_length, 1'b1, DECOMP_EN)) tb_fail("no shape for the exit bundle");
  b.addr = addr;
  b.decode = 2'(rng32());
  b.ctrl = rng_chance(50) ? CTRL_BRANCH : CTRL_JUMP;
  b.behaviour = BEH_ALWAYS;
  b.hint = 1'b1;
  b.target_addr = c.target;
  prog.add_placed(b);

  // three bundles at the target, then a jump to itself that spins until the next redirect
  addr = c.target;
  for (int i = 0; i < 3; i++) begin
    b = new();
    void'(prog.shape(b, rng_range(2, 9), 1'b0, DECOMP_EN));
    b.addr = addr;
    b.decode = 2'(rng32());
    prog.add_placed(b);
    addr += 2 * b.len();
  end
  c.spin = addr;
  b = new();
  void'(prog.shape(b, 3, 1'b1, DECOMP_EN));
  b.addr = addr;
  b.ctrl = CTRL_JUMP;
  b.behaviour = BEH_ALWAYS;
  b.hint = 1'b1;
  b.target_addr = addr;
  prog.add_placed(b);
  return c;
endfunction

// one pass through a case: redirect to the block and wait until the spin loop runs
task automatic cold_pass(input cold_case c, output longint unsigned redirect_at);
  u_core.redirect(c.entry);
  redirect_at = u_core.last_redirect;
  while (u_core.deliver_log.size() == 0 || u_core.deliver_log[u_core.deliver_log.size() - 1].addr != c.spin
         || u_core.deliver_log[u_core.deliver_log.size() - 1].cycle <= redirect_at) begin
    @(posedge clk);
  end
  repeat (4) @(posedge clk);
endtask

// cycles from the exit's delivery to the next delivery, after a given cycle
function automatic int cold_gap(input cold_case c, input longint unsigned after, output int unsigned next_addr);
  for (int i = deliver_at_or_after(after); i >= 0 && i + 1 < u_core.deliver_log.size(); i++) begin
    if (u_core.deliver_log[i].addr == c.exit_addr) begin
      next_addr = u_core.deliver_log[i+1].addr;
      return int'(u_core.deliver_log[i+1].cycle - u_core.deliver_log[i].cycle);
    end
  end
  next_addr = 0;
  return -1;
endfunction

task automatic test_btb_cold_target();
  cold_case        cases[$];
  cold_case        c;
  longint unsigned redirect_at;
  int              gap;
  int unsigned     next_addr;
  int              worst[2];
  int              best[2];
  int              cold_worst;
  int              cold_best;
  int              before_max[2];
  int              before_min[2];
  int              measured[2];
  int              failures;
  bit [7:0]        offsets[2];
  string           first_failure;

  // every target offset with the exit in the second packet after three or more short bundles, and
  // with the exit in the first packet, where at most two bundles fit before it
  prog = new();
  prog.base = TCM_BASE + 32'h1000;
  for (int offset = 0; offset < 8; offset++) begin
    cases.push_back(build_cold_case(TCM_BASE + 32'h1000 + 32'h100 * cases.size(), 1, 3, offset));
    cases.push_back(build_cold_case(TCM_BASE + 32'h1000 + 32'h100 * cases.size(), 1, rng_range(4, 6), offset));
    cases.push_back(build_cold_case(TCM_BASE + 32'h1000 + 32'h100 * cases.size(), 0, 2, offset));
    cases.push_back(build_cold_case(TCM_BASE + 32'h1000 + 32'h100 * cases.size(), 0, rng_range(0, 1), offset));
  end
  prog.main_count = prog.bundles.size();
  prog.entry = cases[0].entry;

  use_core_defaults();
  bring_up(prog, 1'b0, 1'b0);
  u_core.active = 1'b1;
  u_core.last_delivery = u_core.cycle;
  u_core.watchdog_en = 1'b1;

  foreach (worst[p]) begin
    worst[p] = 0;
    best[p] = 1000;
    before_max[p] = 0;
    before_min[p] = 1000;
    measured[p] = 0;
    offsets[p] = '0;
  end
  cold_worst = 0;
  cold_best = 1000;
  failures = 0;
  first_failure = "";

  foreach (cases[i]) begin
    c = cases[i];

    // untrained pass: predecode corrects a jump, and the core redirects a branch
    cold_pass(c, redirect_at);
    gap = cold_gap(c, redirect_at, next_addr);
    if (gap < 0) tb_fail($sformatf("case %0d: exit 0x%08h not delivered", i, c.exit_addr));
    if (prog.at[c.exit_addr].ctrl == CTRL_JUMP) begin
      if (next_addr != c.target) tb_fail($sformatf("case %0d: jump 0x%08h not followed by its target", i, c.exit_addr));
      if (gap > cold_worst) cold_worst = gap;
      if (gap < cold_best) cold_best = gap;
    end

    // trained pass
    cold_pass(c, redirect_at);
    gap = cold_gap(c, redirect_at, next_addr);
    if (gap < 0 || next_addr != c.target) tb_fail($sformatf("case %0d: exit 0x%08h not followed by its target", i, c.exit_addr));
    measured[c.exit_packet]++;
    offsets[c.exit_packet][c.target_offset] = 1'b1;
    if (gap > worst[c.exit_packet]) worst[c.exit_packet] = gap;
    if (gap < best[c.exit_packet]) best[c.exit_packet] = gap;
    if (c.leading > before_max[c.exit_packet]) before_max[c.exit_packet] = c.leading;
    if (c.leading < before_min[c.exit_packet]) before_min[c.exit_packet] = c.leading;
    if (gap != 2) begin
      failures++;
      $display("btb_cold_target: case %0d entry 0x%08h, %0d bundles before the exit at 0x%08h (packet %0d), target 0x%08h: gap %0d cycles",
               i, c.entry, c.leading, c.exit_addr, c.exit_packet, c.target, gap);
      if (first_failure == "") begin
        first_failure = $sformatf("exit 0x%08h in packet %0d after %0d bundles, target offset %0d: next bundle %0d cycles later, expected 2",
                                  c.exit_addr, c.exit_packet, c.leading, c.target_offset, gap);
      end
    end
  end
  stop_core();

  for (int p = 0; p < 2; p++) begin
    tb_measure($sformatf("btb_cold_target_packet%0d_cases", p), $sformatf("%0d", measured[p]));
    tb_measure($sformatf("btb_cold_target_packet%0d_bundles_before", p), $sformatf("%0d..%0d", before_min[p], before_max[p]));
    tb_measure($sformatf("btb_cold_target_packet%0d_target_offsets", p), $sformatf("%b", offsets[p]));
    tb_measure($sformatf("btb_cold_target_packet%0d_gap_cycles", p), $sformatf("%0d..%0d", best[p], worst[p]));
  end
  tb_measure("btb_cold_target_untrained_jump_gap_cycles", $sformatf("%0d..%0d", cold_best, cold_worst));
  tb_measure("btb_cold_target_gaps_not_2", $sformatf("%0d", failures));
  if (offsets[0] != 8'hFF || offsets[1] != 8'hFF) tb_fail("not every target offset was measured");
  if (failures != 0) tb_fail($sformatf("%0d of %0d trained exits not followed two cycles later, first: %s",
                                       failures, cases.size(), first_failure));
endtask

// interrupts while parked on a wait bundle

task automatic wait_delivered(input int unsigned addr);
  while (u_core.deliver_log.size() == 0 || u_core.deliver_log[u_core.deliver_log.size() - 1].addr != addr) begin
    @(posedge clk);
  end
endtask

// cycles from a redirect to the first presentation after it, which must be the given address
function automatic int unsigned presented_after_redirect(input string label, input longint unsigned at,
                                                         input int unsigned expected);
  int first;
  first = present_after(at);
  if (first < 0) tb_fail($sformatf("%s: nothing presented after the redirect to 0x%08h", label, expected));
  if (u_core.present_log[first].addr != expected) begin
    tb_fail($sformatf("%s: 0x%08h presented first, expected 0x%08h", label, u_core.present_log[first].addr, expected));
  end
  return 32'(u_core.present_log[first].cycle - at);
endfunction

task automatic test_wake_interrupt();
  gen_cfg          cfg;
  int              indexes[$];
  int              handler;
  int              w;
  int unsigned     successor;
  longint unsigned delivered;
  longint unsigned at;
  int unsigned     latency;
  int unsigned     entry_worst;
  int unsigned     entry_best;
  int unsigned     return_worst;
  int unsigned     return_best;
  int unsigned     unresolved;
  bit              with_unresolved;
  bit              with_wake;
  int unsigned     checked_before;
  string           label;

  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h300 + 2 * rng_range(0, 7), 220);
  indexes = '{20, 45, 70, 95, 120, 145, 200};
  foreach (indexes[i]) prog.bundles[indexes[i]].wait_kind = (i % 2 == 0) ? WAIT_SLEEP : WAIT_FRAME;
  prog.encode_all();
  handler = 180;

  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.watchdog_limit = 2000;
  bring_up(prog);

  entry_worst = 0;
  entry_best = '1;
  return_worst = 0;
  return_best = '1;

  // cases: plain, bundles unresolved, wake in the redirect cycle, and both. In the last case the
  // wake releases the park first and the redirect then drops the released wait bundle, which sets
  // the latch again. In the third the wait bundle has completed, so nothing is latched after it.
  for (int k = 0; k < 4; k++) begin
    w = indexes[k];
    with_unresolved = (k == 1 || k == 3);
    with_wake = (k == 2 || k == 3);
    label = $sformatf("wait bundle %0d (%s%s)", w, with_unresolved ? "unresolved" : "resolved",
                      with_wake ? ", wake with the redirect" : "");
    successor = prog.bundles[w + 1].addr;

    // late resolves, so the wait bundle and those before it are still unresolved when it parks
    if (with_unresolved) begin
      wait_delivered(prog.bundles[w - 12].addr);
      u_core.resolve_min = 60;
      u_core.resolve_max = 60;
    end
    wait_delivered(prog.bundles[w].addr);
    delivered = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
    if (with_unresolved) begin
      repeat (rng_range(3, 8)) @(posedge clk);
    end else begin
      u_core.drain();
      repeat (rng_range(3, 10)) @(posedge clk);
    end
    if (present_after(delivered) >= 0) begin
      tb_fail($sformatf("%s: bundle 0x%08h presented while parked", label, u_core.present_log[present_after(delivered)].addr));
    end
    unresolved = u_core.pending.size();
    if (with_unresolved && unresolved == 0) tb_fail($sformatf("%s: no bundle unresolved at the interrupt", label));
    if (!with_unresolved && unresolved != 0) tb_fail($sformatf("%s: %0d bundles unresolved at the interrupt", label, unresolved));
    tb_measure($sformatf("wake_interrupt_case%0d_unresolved", k), $sformatf("%0d", unresolved));

    // the interrupt
    checked_before = u_core.checked;
    if (with_wake) u_core.wake_request = 1'b1;
    u_core.redirect(prog.bundles[handler].addr);
    at = u_core.last_redirect;
    if (with_wake && u_core.last_wake != at) tb_fail($sformatf("%s: wake not in the redirect cycle", label));
    u_core.resolve_min = 1;
    u_core.resolve_max = 3;
    repeat (10) @(posedge clk);
    latency = presented_after_redirect(label, at, prog.bundles[handler].addr);
    tb_measure($sformatf("wake_interrupt_case%0d_handler_cycles", k), $sformatf("%0d", latency));
    if (latency > entry_worst) entry_worst = latency;
    if (latency < entry_best) entry_best = latency;

    // the handler returns to the successor of the wait bundle
    run_until_checked(checked_before + 6);
    u_core.redirect(successor);
    at = u_core.last_redirect;
    repeat (10) @(posedge clk);
    latency = presented_after_redirect($sformatf("%s, return", label), at, successor);
    tb_measure($sformatf("wake_interrupt_case%0d_return_cycles", k), $sformatf("%0d", latency));
    if (latency > return_worst) return_worst = latency;
    if (latency < return_best) return_best = latency;
  end

  // the next wait bundle finds the latch that the last case set, and leaves its park at once
  wait_delivered(prog.bundles[indexes[4]].addr);
  repeat (8) @(posedge clk);
  w = present_index(prog.bundles[indexes[4]].addr, 0);
  while (w >= 0 && present_index(prog.bundles[indexes[4]].addr, w + 1) >= 0) w = present_index(prog.bundles[indexes[4]].addr, w + 1);
  if (w < 0 || w + 1 >= u_core.present_log.size()) begin
    tb_fail("wait bundle after the dropped released park: successor not presented without a wake, latch not set again");
  end
  latency = 32'(u_core.present_log[w + 1].cycle - u_core.present_log[w].cycle);
  tb_measure("wake_interrupt_latched_successor_cycles", $sformatf("%0d", latency));
  if (u_core.present_log[w + 1].addr != prog.bundles[indexes[4] + 1].addr || latency != 3) begin
    tb_fail($sformatf("wait bundle after the dropped released park: 0x%08h presented %0d cycles after it, expected 0x%08h after 3",
                      u_core.present_log[w + 1].addr, latency, prog.bundles[indexes[4] + 1].addr));
  end

  // the last wait bundle still parks and wakes as usual
  wait_delivered(prog.bundles[indexes[5]].addr);
  delivered = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
  repeat (rng_range(5, 20)) @(posedge clk);
  if (present_after(delivered) >= 0) tb_fail("last wait bundle: a bundle was presented while parked");
  u_core.pulse_wake();
  at = u_core.last_wake;
  repeat (8) @(posedge clk);
  latency = presented_after_redirect("last wait bundle, wake", at, prog.bundles[indexes[5] + 1].addr);
  tb_measure("wake_interrupt_final_wake_cycles", $sformatf("%0d", latency));
  if (latency != 3) tb_fail($sformatf("last wait bundle: successor %0d cycles after the wake, not 3", latency));
  wake_interrupt_again(indexes[6]);
  run_until_checked(u_core.checked + 10);
  stop_core();

  tb_measure("wake_interrupt_handler_cycles", $sformatf("%0d..%0d", entry_best, entry_worst));
  tb_measure("wake_interrupt_return_cycles", $sformatf("%0d..%0d", return_best, return_worst));
  if (entry_worst != 4 || entry_best != 4) begin
    tb_fail($sformatf("first handler bundle %0d..%0d cycles after the interrupt, not 4", entry_best, entry_worst));
  end
  if (return_worst != 4 || return_best != 4) begin
    tb_fail($sformatf("successor %0d..%0d cycles after the return redirect, not 4", return_best, return_worst));
  end
endtask

// A wait bundle released by a wake in a parked cycle is then re-executed by the redirect that
// resolves it (i_exe_again). The redirect sets the latch again, so the wait bundle presented again
// leaves its park at once: successor 3 cycles after it, with no second wake.
task automatic wake_interrupt_again(input int w);
  longint unsigned delivered;
  longint unsigned at;
  int unsigned     wakes;
  int unsigned     agains;
  int unsigned     latency;
  int              first;

  wait_delivered(prog.bundles[w - 12].addr);
  u_core.resolve_min = 20;
  u_core.resolve_max = 20;
  wait_delivered(prog.bundles[w].addr);
  delivered = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
  repeat (4) @(posedge clk);
  if (present_after(delivered) >= 0) tb_fail("re-executed wait bundle: a bundle was presented while parked");
  u_core.pulse_wake();
  at = u_core.last_wake;
  repeat (6) @(posedge clk);
  latency = presented_after_redirect("re-executed wait bundle, wake", at, prog.bundles[w + 1].addr);
  if (latency != 3) tb_fail($sformatf("re-executed wait bundle: successor %0d cycles after the wake, not 3", latency));

  // the wait bundle resolves with a re-execute
  while (u_core.pending.size() == 0 || u_core.pending[0].addr != prog.bundles[w].addr) @(posedge clk);
  agains = u_core.agains;
  wakes = u_core.wakes;
  u_core.again_permille = 1000;
  while (u_core.agains == agains) @(posedge clk);
  u_core.again_permille = 0;
  at = u_core.last_redirect;
  u_core.resolve_min = 1;
  u_core.resolve_max = 3;
  repeat (12) @(posedge clk);
  latency = presented_after_redirect("re-executed wait bundle, redirect", at, prog.bundles[w].addr);
  tb_measure("wake_interrupt_again_wait_cycles", $sformatf("%0d", latency));
  if (latency != 4) tb_fail($sformatf("re-executed wait bundle presented %0d cycles after the redirect, not 4", latency));
  first = present_after(at);
  if (first + 1 >= u_core.present_log.size()) begin
    tb_measure("wake_interrupt_again_successor_cycles", "none");
    tb_fail("re-executed wait bundle: still parked 8 cycles after it was presented, the redirect did not set the latch again");
  end else begin
    latency = 32'(u_core.present_log[first + 1].cycle - u_core.present_log[first].cycle);
    tb_measure("wake_interrupt_again_successor_cycles", $sformatf("%0d", latency));
    if (u_core.present_log[first + 1].addr != prog.bundles[w + 1].addr || latency != 3) begin
      tb_fail($sformatf("re-executed wait bundle: 0x%08h presented %0d cycles after it, expected 0x%08h after 3",
                        u_core.present_log[first + 1].addr, latency, prog.bundles[w + 1].addr));
    end
  end
  if (u_core.wakes != wakes) tb_fail("re-executed wait bundle: a second wake was given");
endtask

// dictionary and region writes while parked with the Q-Channel stopped, and a wake before the exit

task automatic test_quiesce_wake();
  gen_cfg          cfg;
  int              indexes[2];
  int              w;
  int unsigned     addr;
  logic [7:0]      dict_index[2];
  logic [31:0]     word;
  bit              done;
  longint unsigned delivered;
  longint unsigned woke;
  int              first;
  int unsigned     latency;
  int unsigned     worst;
  int unsigned     best;
  int unsigned     after_wake;
  int              seen_new;

  // Bundles after each wait bundle start with a compressed slot at one chosen dictionary index,
  // which the test rewrites while parked.
  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h400 + 2 * rng_range(0, 7), 200);
  indexes = '{60, 130};
  foreach (indexes[r]) begin
    prog.bundles[indexes[r]].wait_kind = WAIT_FRAME;
    dict_index[r] = 8'(rng32());
    if (r == 1 && dict_index[1] == dict_index[0]) dict_index[1] = dict_index[0] + 8'd1;
    for (int j = 1; j <= 4; j++) begin
      prog.bundles[indexes[r] + j].slots = rng_range(1, 4);
      prog.bundles[indexes[r] + j].cmask = 4'(rng32()) | 4'b0001;
      prog.bundles[indexes[r] + j].cmask &= 4'((1 << prog.bundles[indexes[r] + j].slots) - 1);
    end
  end
  prog.place(prog.base);
  foreach (indexes[r]) begin
    for (int j = 1; j <= 4; j++) begin
      addr = prog.bundles[indexes[r] + j].addr;
      prog.put_parcel(addr + 2, {dict_index[r], 8'(rng32())});
    end
  end

  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.watchdog_limit = 2000;
  bring_up(prog);
  worst = 0;
  best = '1;
  seen_new = 0;

  foreach (indexes[r]) begin
    w = indexes[r];
    wait_delivered(prog.bundles[w].addr);
    delivered = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
    repeat (5) @(posedge clk);
    u_apb.read_expect(REG_STATUS, 32'h0000_0005, 1'b0, 32'h0000_0007);

    // stop the AXI master through the power controller
    u_q.request(done);
    if (!done) tb_fail($sformatf("round %0d: Q-Channel request not accepted", r));
    tb_measure($sformatf("quiesce_wake_round%0d_qaccept_fall_cycles", r), $sformatf("%0d", u_q.last_cycles - 1));
    if (u_q.last_cycles - 1 != 3) begin
      tb_fail($sformatf("round %0d: o_qaccept_n fell %0d cycles after i_qreq_n, not 3", r, u_q.last_cycles - 1));
    end
    u_apb.read_expect(REG_STATUS, 32'h0000_0007, 1'b0, 32'h0000_0007);

    // a new word at the chosen index, and the program's page switched to static mode and back
    word = prog.dict[dict_index[r]] ^ (rng32() | 32'h0000_0100);
    u_apb.write_expect(REG_DICT + 12'(4 * dict_index[r]), word, 1'b0);
    u_apb.read_expect(REG_DICT + 12'(4 * dict_index[r]), word, 1'b0);
    model.write_dict(dict_index[r], word);
    prog.dict[dict_index[r]] = word;
    write_region(2, prog.base, prog.limit + 1024, r == 0, 1'b1);
    check_apb($sformatf("round %0d writes while parked and stopped", r));
    if (present_after(delivered) >= 0) tb_fail($sformatf("round %0d: bundle presented while parked", r));

    // wake with the Q-Channel still stopped
    u_core.pulse_wake();
    woke = u_core.last_wake;
    repeat (8) @(posedge clk);
    first = present_after(delivered);
    if (first < 0) tb_fail($sformatf("round %0d: nothing presented after the wake", r));
    if (u_core.present_log[first].addr != prog.bundles[w + 1].addr) begin
      tb_fail($sformatf("round %0d: 0x%08h presented after the wake, expected 0x%08h", r,
                        u_core.present_log[first].addr, prog.bundles[w + 1].addr));
    end
    latency = 32'(u_core.present_log[first].cycle - woke);
    tb_measure($sformatf("quiesce_wake_round%0d_wake_cycles", r), $sformatf("%0d", latency));
    if (latency > worst) worst = latency;
    if (latency < best) best = latency;

    // TCM fetch goes on while stopped, then leave the stopped state
    after_wake = u_core.checked;
    run_until_checked(after_wake + 12);
    u_apb.read_expect(REG_STATUS, 32'h0000_0002, 1'b0, 32'h0000_0007);
    u_q.exit(done);
    if (!done) tb_fail($sformatf("round %0d: Q-Channel exit not acknowledged", r));
    tb_measure($sformatf("quiesce_wake_round%0d_qaccept_rise_cycles", r), $sformatf("%0d", u_q.last_cycles - 1));
    if (u_q.last_cycles - 1 != 3) begin
      tb_fail($sformatf("round %0d: o_qaccept_n rose %0d cycles after i_qreq_n, not 3", r, u_q.last_cycles - 1));
    end

    // the rewritten word was delivered, through the scoreboard
    for (int i = deliver_at_or_after(woke); i >= 0 && i < u_core.deliver_log.size(); i++) begin
      for (int j = 1; j <= 4; j++) begin
        if (u_core.deliver_log[i].addr == prog.bundles[w + j].addr) seen_new++;
      end
    end
  end
  run_until_checked(u_core.checked + 40);
  stop_core();
  check_apb("end of rounds");

  tb_measure("quiesce_wake_wake_cycles", $sformatf("%0d..%0d", best, worst));
  tb_measure("quiesce_wake_bundles_with_new_word", $sformatf("%0d", seen_new));
  if (seen_new < 8) tb_fail($sformatf("only %0d of 8 bundles with the rewritten word delivered", seen_new));
  if (worst != 3 || best != 3) tb_fail($sformatf("wake to successor %0d..%0d cycles with the Q-Channel stopped, not 3", best, worst));
endtask

// dispatch

// Every test runs in a process of its own (fork ... join), so Verilator turns each test into a
// C++ function of its own instead of inlining the whole suite into one function, which the C++
// compiler can't optimize in reasonable time.
task automatic run_test(input string test);
  case (test)
    "smoke":             fork test_smoke(); join
    "throughput":        fork test_throughput(); join
    "redirect_latency":  fork test_redirect_latency(); join
    "btb_bubble":        fork test_btb_bubble(); join
    "static_timing":     fork test_static_timing(); join
    "random_dynamic":    fork test_random_dynamic(); join
    "loader_other_bank": fork test_loader_other_bank(); join
    "loader_same_bank":  fork test_loader_same_bank(); join
    "reset_mid_traffic": fork test_reset_mid_traffic(); join
    "regs":              fork test_regs(); join
    "illegal":           fork test_illegal(); join
    "wake":              fork test_wake(); join
    "inflight_limit":    fork test_inflight_limit(); join
    "random_mixed":      fork test_random_mixed(); join
    "loader_errors":     fork test_loader_errors(); join
    "btb_cold_target":   fork test_btb_cold_target(); join
    "wake_interrupt":    fork test_wake_interrupt(); join
    "quiesce_wake":      fork test_quiesce_wake(); join
    default: begin
      bit found;
      run_loop_test(test, found);
      if (!found) run_xip_test(test, found);
      if (!found) run_reg_test(test, found);
      if (!found) run_cover_test(test, found);
      if (!found) run_stop_test(test, found);
      if (!found) run_wake_test(test, found);
      if (!found) run_key_test(test, found);
      if (!found) run_btb_test(test, found);
      if (!found) run_backdoor_test(test, found);
      if (!found) run_scrub_test(test, found);
      if (!found) run_ecc_test(test, found);
      if (!found) run_dict_test(test, found);
      if (!found) tb_fail($sformatf("no test named %s", test));
    end
  endcase
endtask
