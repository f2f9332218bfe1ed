// RAM backdoor checks, and random errors in static TCM code against the timing model

// loader read of one word against the model, and the ECC registers after
task automatic backdoor_read_check(input logic [31:0] addr, input string what);
  logic [63:0] data[$];
  logic [1:0]  resp;
  bit   [63:0] expected;
  bit   [1:0]  expected_resp;
  u_loader.read_burst(addr, 1, 1'b0, data, resp);
  model.loader_read_beat(addr, expected, expected_resp);
  if (resp !== expected_resp || data[0] !== expected) begin
    tb_fail($sformatf("backdoor: %s at 0x%08h read 0x%016h response %0d, the model 0x%016h response %0d", what,
                      addr, data[0], resp, expected, expected_resp));
  end
endtask

task automatic test_ram_backdoor();
  gen_cfg          cfg;
  code_image       p;
  logic [31:0]     addr;
  bd_word_t        word;
  int unsigned     bit_index;
  int unsigned     tcm_before;
  int unsigned     cache_before;
  int unsigned     tcm_after;
  int unsigned     cache_after;
  logic [31:0]     line;
  int              holders;
  int              lines;

  // Rows written through the loader hold the model's codewords, in every bank, half and row.
  cfg = default_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h300 + 2 * rng_range(0, 7), 60);
  use_core_defaults();
  loader_fill = 1'b1;
  bring_up(prog, 1'b0, 1'b0);
  ecc_write_ctrl(32'h0000_0901);
  bd_tcm_check(TCM_BASE, TCM_BASE + TCM_BYTES - 1);

  // the backdoor fill, and a program loaded over it
  bd_tcm_fill_random();
  load_program(prog);
  bd_tcm_check(TCM_BASE, TCM_BASE + TCM_BYTES - 1);

  // Flipped and stuck bits in bank 1, away from the program, read back through the loader:
  // one error corrects, two are refused.
  for (int n = 0; n < 12; n++) begin
    addr = BANK1 + 8 * rng_range(0, TCM_BANK_BYTES / 8 - 1);
    bit_index = rng_range(0, 71);
    word = bd_tcm_peek(addr);
    if (n % 3 == 1) bd_tcm_stick(addr, bit_index, !word[bit_index]);
    else bd_tcm_flip(addr, bit_index);
    if (n % 3 == 2) bd_tcm_flip(addr, (bit_index + 1 + rng_range(0, 69)) % 72);
    backdoor_read_check(addr, (n % 3 == 0) ? "flipped bit" : (n % 3 == 1) ? "stuck bit" : "two flipped bits");
  end
  bd_tcm_check(TCM_BASE, TCM_BASE + TCM_BYTES - 1);
  u_apb.read_expect(REG_ECC_CE_COUNT, model.ecc_ce_count, 1'b0);
  u_apb.read_expect(REG_ECC_STATUS, model.ecc_status_read(), 1'b0, 32'h0000_001F);
  u_apb.read_expect(REG_ECC_UE_ADDR, model.ecc_ue_addr, 1'b0);
  tb_measure("ram_backdoor_corrected", $sformatf("%0d", model.ecc_ce_count));
  bd_tcm_unstick_all();
  check_apb("backdoor errors");

  // fetch enables the TCM macros
  bd_enables(tcm_before, cache_before);
  boot_at(prog.entry);
  run_until_checked(40);
  stop_core();
  bd_enables(tcm_after, cache_after);
  tb_measure("ram_backdoor_tcm_enables", $sformatf("%0d", tcm_after - tcm_before));
  if (tcm_after == tcm_before) tb_fail("backdoor: no TCM macro enable counted while fetching");
  if (!XIP_EN) return;

  // Lines installed by fills hold the plaintext with valid check bits in one of the two ways.
  cfg = default_cfg();
  p = new();
  p.build_straight(cfg, XIP_BASE + 32'h100 + 2 * rng_range(0, 15), 60);
  prog = p;
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b0, 1'b1, 1'b0, rng32());
  xip_set_key(0, xip_random_key());
  xip_ext_images = {p};
  xip_prefetch = 1'b0;
  use_core_defaults();
  u_core.watchdog_limit = 1000;
  xip_setup(p, p.entry);
  xip_run(50);
  stop_core();
  lines = 0;
  for (line = p.base & ~32'h1F; line + 32 <= u_core.deliver_log[u_core.deliver_log.size() - 1].addr; line += 32) begin
    holders = 0;
    for (int way = 0; way < 2; way++) begin
      bit same;
      same = 1'b1;
      for (int unsigned w = 0; w < 4; w++) begin
        bd_cache_peek(way, line + 8 * w, word);
        if ($isunknown(word) || ecc_decode(word).status != ECC_CLEAN) same = 1'b0;
        for (int b = 0; b < 8; b++) begin
          if (p.image.exists(line + 8 * w + b) && word[8*b+:8] !== p.image[line + 8 * w + b]) same = 1'b0;
        end
      end
      if (same) holders++;
    end
    if (holders == 0) tb_fail($sformatf("backdoor: line 0x%08h is in neither way with valid check bits", line));
    lines++;
  end
  tb_measure("ram_backdoor_cache_lines", $sformatf("%0d", lines));
  if (lines == 0) tb_fail("backdoor: no cache line checked");
  bd_enables(tcm_after, cache_after);
  if (cache_after == cache_before) tb_fail("backdoor: no cache macro enable counted while fetching");
endtask

// Static TCM code with flipped, double and stuck bits in random words, against the timing
// model cycle by cycle: every retry, entry and replacement, and fault 6, with backpressure on
// odd seeds. The scrubber is off, so the corrected count is the model's.
task automatic test_ecc_static_random();
  gen_cfg      cfg;
  logic [31:0] addr;
  int unsigned stuck;
  int unsigned doubles;
  int unsigned bit_index;
  bit          used[logic [31:0]];
  cfg = default_cfg();
  cfg.main_bundles = 160;
  cfg.pct_wait = 2;
  cfg.pct_indirect = 2;
  prog = new();
  prog.build(cfg, TCM_BASE + 32'h800 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.ready_percent = seed[0] ? 70 : 100;
  u_core.resolve_max = seed[0] ? 6 : 2;
  u_core.wake_max = 6;
  u_core.fault_resume_next = 1'b1;
  bring_up(prog, 1'b1, 1'b0);
  ecc_write_ctrl(32'h0000_0901);
  check_apb("scrubber off");

  // one error, or two, in each of 40 different words
  stuck = 0;
  doubles = 0;
  used.delete();
  for (int i = 0; i < 40; i++) begin
    do addr = (prog.base + 8 * rng_range(0, (prog.limit - prog.base) / 8)) & ~32'h7; while (used.exists(addr));
    used[addr] = 1'b1;
    bit_index = rng_range(0, 71);
    if (i % 3 == 1) begin
      bd_tcm_stick(addr, bit_index, !bd_tcm_peek(addr)[bit_index]);
      stuck++;
    end else begin
      bd_tcm_flip(addr, bit_index);
    end
    if (i % 10 == 7) begin
      bd_tcm_flip(addr, (bit_index + 1 + rng_range(0, 69)) % 72);
      doubles++;
    end
  end

  bd_sync_each_cycle = 1'b1;
  u_core.timing_check = 1'b1;
  boot_at(prog.entry);
  run_until_checked(3000);
  stop_core();
  bd_sync_each_cycle = 1'b0;
  tb_measure("ecc_static_random_retries", $sformatf("%0d", timing.retries));
  tb_measure("ecc_static_random_corrected", $sformatf("%0d", model.ecc_ce_count));
  tb_measure("ecc_static_random_faults", $sformatf("%0d", u_core.faults));
  if (timing.retries == 0) tb_fail("no retry in the run");
  u_apb.read_expect(REG_ECC_CE_COUNT, model.ecc_ce_count, 1'b0);
  check_apb("corrected count");
endtask

// Random loop programs in static TCM code with flipped, stuck and double bits, biased towards the
// words of loop setups, loop ends, their fall-through bundles and loop bodies. Every bundle is
// checked on the timing model's cycle, with backpressure on odd seeds. The scrubber is off.

// a random word of one of the bundles listed, or of the whole image when the list is empty
function automatic logic [31:0] ecc_loop_pick_word(input int indices[$]);
  bundle_desc b;
  if (indices.size() == 0) return (prog.base + 8 * rng_range(0, (prog.limit - prog.base) / 8)) & ~32'h7;
  b = prog.bundles[indices[rng_range(0, indices.size() - 1)]];
  return ecc_first_word(b) + 8 * rng_range(0, (ecc_last_word(b) - ecc_first_word(b)) / 8);
endfunction

task automatic test_ecc_loop_random();
  gen_cfg      cfg;
  logic [31:0] addr;
  int          setups[$];
  int          buffered_falls[$];
  int          ends[$];
  int          falls[$];
  int          bodies[$];
  int          chosen[$];
  int          errors;
  int unsigned bit_index;
  int unsigned stuck;
  int unsigned doubles;
  int unsigned waits;
  bit          used[logic [31:0]];
  bit          unsafe[logic [31:0]];
  bit          is_end[int];

  cfg = loop_random_cfg(rng_chance(30));
  prog = new();
  prog.build(cfg, TCM_BASE + 32'h800 + 2 * rng_range(0, 7));

  // loops, and a wait bundle at some loop ends and fall-throughs
  waits = 0;
  foreach (prog.bundles[i]) begin
    bundle_desc b;
    b = prog.bundles[i];
    if (b.ctrl != CTRL_LOOP || b.loop_body <= 0 || i + b.loop_body + 1 >= prog.main_count) continue;
    setups.push_back(i);
    if (b.loop_buffered && b.loop_count > 1) buffered_falls.push_back(i + b.loop_body + 1);
    ends.push_back(i + b.loop_body);
    falls.push_back(i + b.loop_body + 1);
    is_end[i + b.loop_body] = 1'b1;
    for (int k = i + 1; k <= i + b.loop_body; k++) bodies.push_back(k);
  end
  foreach (ends[k]) begin
    if (prog.bundles[ends[k]].ctrl == CTRL_NONE && rng_chance(15)) begin
      prog.bundles[ends[k]].wait_kind = rng_chance(50) ? WAIT_SLEEP : WAIT_FRAME;
      waits++;
    end
    if (prog.bundles[falls[k]].ctrl == CTRL_NONE && rng_chance(10)) begin
      prog.bundles[falls[k]].wait_kind = rng_chance(50) ? WAIT_SLEEP : WAIT_FRAME;
      waits++;
    end
  end
  prog.place(prog.base);

  use_core_defaults();
  loop_core_random(100, 0);
  u_core.spurious_wake_permille = 0;
  u_core.ready_percent = seed[0] ? rng_range(40, 80) : 100;
  u_core.fault_resume_next = 1'b1;
  u_core.watchdog_limit = 3000;
  loop_bring_up(1'b1, 1'b1, 1'b0);
  ecc_write_ctrl(32'h0000_0901);
  check_apb("scrubber off");

  // A double error faults its bundle, and the fault handler resumes at the next bundle. Such a
  // word is kept out of loop setups, loop ends and wait bundles, where skipping the bundle would
  // leave a level on the stack or skip a park.
  foreach (prog.bundles[i]) begin
    if (prog.bundles[i].ctrl == CTRL_NONE && prog.bundles[i].wait_kind == WAIT_NONE && !is_end.exists(i)) continue;
    for (addr = ecc_first_word(prog.bundles[i]); addr <= ecc_last_word(prog.bundles[i]); addr += 8) unsafe[addr] = 1'b1;
  end

  // errors, most of them in loop words
  errors = ((prog.limit - prog.base) / 32 < 16) ? 16 : ((prog.limit - prog.base) / 32 > 48) ? 48 : (prog.limit - prog.base) / 32;
  stuck = 0;
  doubles = 0;
  for (int i = 0; i < errors; i++) begin
    int tries;
    tries = 0;
    do begin
      case (rng_range(0, 19))
        0, 1, 2, 3, 4, 5, 6: if (buffered_falls.size() > 0) chosen = buffered_falls; else chosen = falls;
        7, 8, 9, 10: chosen = ends;
        11, 12, 13: chosen = setups;
        14, 15, 16: chosen = bodies;
        default: chosen.delete();
      endcase
      addr = ecc_loop_pick_word(chosen);
      tries++;
    end while (used.exists(addr) && tries < 20);
    if (used.exists(addr)) continue;
    used[addr] = 1'b1;
    bit_index = rng_range(0, 71);
    if (i % 3 != 0) begin
      bd_tcm_stick(addr, bit_index, !bd_tcm_peek(addr)[bit_index]);
      stuck++;
    end else begin
      bd_tcm_flip(addr, bit_index);
    end
    if (i % 8 == 5 && !unsafe.exists(addr)) begin
      bd_tcm_flip(addr, (bit_index + 1 + rng_range(0, 69)) % 72);
      doubles++;
    end
  end

  bd_sync_each_cycle = 1'b1;
  boot_at(prog.entry);
  run_until_checked(10000);
  stop_core();

  tb_measure("ecc_loop_random_bundles", $sformatf("%0d", u_core.checked));
  tb_measure("ecc_loop_random_error_words", $sformatf("%0d", used.size()));
  tb_measure("ecc_loop_random_stuck_words", $sformatf("%0d", stuck));
  tb_measure("ecc_loop_random_double_words", $sformatf("%0d", doubles));
  tb_measure("ecc_loop_random_wait_bundles_added", $sformatf("%0d", waits));
  tb_measure("ecc_loop_random_retries", $sformatf("%0d", timing.retries));
  tb_measure("ecc_loop_random_corrected", $sformatf("%0d", model.ecc_ce_count));
  tb_measure("ecc_loop_random_faults", $sformatf("%0d", u_core.faults));
  tb_measure("ecc_loop_random_replay_loop_backs", $sformatf("%0d", timing.replay_loop_backs));
  tb_measure("ecc_loop_random_loop_restarts", $sformatf("%0d", timing.loop_restarts));
  foreach (timing.fall_through_retries[k]) begin
    tb_measure($sformatf("ecc_loop_random_fall_through_retries_case%0d", k + 1),
               $sformatf("%0d", timing.fall_through_retries[k]));
  end
  check_loop_predictions("ecc_loop_random");
  if (timing.retries == 0) tb_fail("no retry in the run");
  u_apb.read_expect(REG_ECC_CE_COUNT, model.ecc_ce_count, 1'b0);
  check_apb("corrected count");
  u_core.timing_check = 1'b0;
  bd_sync_each_cycle = 1'b0;
endtask

task automatic run_backdoor_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "ram_backdoor": fork test_ram_backdoor(); join
    "ecc_static_random": fork test_ecc_static_random(); join
    "ecc_loop_random": fork test_ecc_loop_random(); join
    default: found = 1'b0;
  endcase
endtask
