// Wake stress: wait bundles in loops of every kind, with wakes and redirects at random cycles

// Random loop program with wait bundles. Every loop body gets a wait bundle as its first bundle
// at random, and as its last one too with end_waits, where that bundle is plain.
function automatic void wake_stress_program(input bit branches, input bit end_waits, input int unsigned start,
                                            output int handler_first, output int handler_last);
  gen_cfg cfg;
  int     first;
  int     last;
  cfg = default_cfg();
  cfg.loops_en = 1'b1;
  cfg.main_bundles = rng_range(25, 60);
  cfg.functions = rng_range(1, 3);
  cfg.pct_loop = rng_range(20, 40);
  cfg.pct_branch = branches ? rng_range(3, 10) : 0;
  cfg.pct_call = branches ? rng_range(0, 3) : 0;
  cfg.pct_wait = rng_range(8, 20);
  cfg.pct_indirect = 0;
  cfg.pct_illegal = 0;
  cfg.loop_max_depth = 3;
  cfg.loop_max_count = rng_range(2, 5);
  cfg.loop_max_items = rng_range(2, 8);
  cfg.pct_loop_unbuffered = rng_range(15, 40);
  cfg.pct_loop_long_count = 0;
  prog = new();
  prog.build(cfg, start);
  add_loop_handler(cfg, handler_first, handler_last);
  for (int i = 0; i < prog.main_count; i++) begin
    if (prog.bundles[i].ctrl != CTRL_LOOP || prog.bundles[i].loop_body <= 0) continue;
    first = i + 1;
    last = i + prog.bundles[i].loop_body;
    if (prog.bundles[first].ctrl == CTRL_NONE && prog.bundles[first].loop_pop == 2'd0 && rng_chance(50)) begin
      prog.bundles[first].wait_kind = rng_chance(50) ? WAIT_SLEEP : WAIT_FRAME;
    end
    if (prog.bundles[last].ctrl == CTRL_NONE && prog.bundles[last].loop_pop == 2'd0 && end_waits
        && rng_chance(60)) begin
      prog.bundles[last].wait_kind = rng_chance(50) ? WAIT_SLEEP : WAIT_FRAME;
    end
  end

  // every lap of the main body passes the bundle before its closing jump
  if (prog.bundles[prog.main_count - 2].ctrl == CTRL_NONE) prog.bundles[prog.main_count - 2].wait_kind = WAIT_FRAME;
  prog.place(prog.base);
endfunction

int unsigned wake_stress_waits;

function automatic void wake_stress_count_waits();
  wake_stress_waits = 0;
  for (int i = 0; i < prog.main_count; i++) if (prog.bundles[i].wait_kind != WAIT_NONE) wake_stress_waits++;
endfunction

// One phase. In static mode the timing model checks the cycle of every bundle, so every wake
// that must release a park is seen to do so at the right cycle, and wakes can come freely. In
// dynamic mode the core gives a wake only while none is outstanding, and a lost wake hangs the
// front end until the watchdog fires.
task automatic wake_stress_phase(input string label, input bit end_waits, input bit static_all, input bit tokens,
                                 input bit lbuf_en, input int bundles);
  int handler_first;
  int handler_last;
  wake_stress_program(!static_all || rng_chance(50), end_waits, TCM_BASE + 32'h600 + 2 * rng_range(0, 7), handler_first,
                      handler_last);
  wake_stress_count_waits();
  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.ready_percent = rng_chance(30) ? rng_range(20, 50) : rng_range(60, 100);
  u_core.resolve_min = rng_range(1, 6);
  u_core.resolve_max = u_core.resolve_min + rng_range(0, 20);
  u_core.interrupt_permille = rng_range(2, 8);
  u_core.again_permille = rng_range(2, 10);
  u_core.completed_redirect_permille = rng_range(2, 8);
  u_core.loop_interrupt_permille = rng_range(0, 3);
  u_core.loop_handler = prog.bundles[handler_first].addr;
  u_core.loop_handler_end = prog.bundles[handler_last].addr;
  u_core.train_percent = rng_range(70, 100);
  u_core.watchdog_limit = 800;
  u_core.wake_tokens = tokens;
  u_core.stress_wake_percent = rng_range(1, tokens ? 15 : 6);
  u_core.stress_present_wake_percent = static_all ? rng_range(30, 70) : 0;
  u_core.stress_pair_percent = tokens ? 0 : rng_range(20, 50);
  u_core.stress_redirect_percent = rng_range(10, 30);
  u_core.stress_idle_wake = rng_range(6, 30);
  loop_bring_up(static_all, lbuf_en);
  run_until_checked(bundles);
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;

  loop_run_measures({"wake_stress_", label});
  tb_measure($sformatf("wake_stress_%s_wait_bundles_in_program", label), $sformatf("%0d", wake_stress_waits));
  tb_measure($sformatf("wake_stress_%s_interrupts", label), $sformatf("%0d", u_core.interrupts));
  tb_measure($sformatf("wake_stress_%s_loop_saves", label), $sformatf("%0d", u_core.loop_saves));
  tb_measure($sformatf("wake_stress_%s_wakes_at_first_presentation", label), $sformatf("%0d", u_core.present_wakes));
  tb_measure($sformatf("wake_stress_%s_back_to_back_wakes", label), $sformatf("%0d", u_core.paired_wakes));
  tb_measure($sformatf("wake_stress_%s_wakes_with_redirect", label), $sformatf("%0d", u_core.wake_redirects));
  if (static_all) begin
    tb_measure($sformatf("wake_stress_%s_loop_restarts", label), $sformatf("%0d", timing.loop_restarts));
    tb_measure($sformatf("wake_stress_%s_replay_loop_backs", label), $sformatf("%0d", timing.replay_loop_backs));
    tb_measure($sformatf("wake_stress_%s_fetch_loop_backs", label), $sformatf("%0d", timing.fetch_loop_backs));
  end
  if (tokens) begin
    tb_measure($sformatf("wake_stress_%s_wakes_given_back", label), $sformatf("%0d", u_core.tokens_given_back));
    tb_measure($sformatf("wake_stress_%s_parks_on_latched_wake", label), $sformatf("%0d", u_core.tokens_taken_from_latch));
    tb_measure($sformatf("wake_stress_%s_release_bounds_met", label), $sformatf("%0d", u_core.bounds_met));
    tb_measure($sformatf("wake_stress_%s_release_bounds_tight", label), $sformatf("%0d", u_core.bounds_tight));
    tb_measure($sformatf("wake_stress_%s_release_bounds_tight_exact", label), $sformatf("%0d", u_core.bounds_exact));
    tb_measure($sformatf("wake_stress_%s_release_bounds_loose", label), $sformatf("%0d", u_core.bounds_loose));
    tb_measure($sformatf("wake_stress_%s_release_bounds_skipped", label), $sformatf("%0d", u_core.bounds_skipped));
    if (u_core.bounds_met == 0) tb_fail($sformatf("wake_stress %s: no release bound was checked", label));
    if (u_core.bounds_exact == 0) tb_fail($sformatf("wake_stress %s: no release was checked to the cycle", label));
  end
  check_loop_predictions({"wake_stress_", label});
  if (u_core.wakes == 0) tb_fail($sformatf("wake_stress %s: no wake given", label));
  u_core.wake_tokens = 1'b0;
  u_core.stress_wake_percent = 0;
  u_core.stress_present_wake_percent = 0;
  u_core.stress_pair_percent = 0;
  u_core.stress_redirect_percent = 0;
  u_core.stress_idle_wake = 0;
endtask

// Without end_waits no wait bundle ends a loop body, so no wait bundle takes a loop restart.
task automatic test_wake_stress(input bit end_waits);
  wake_stress_phase("static", end_waits, 1'b1, 1'b0, 1'b1, 3000);
  wake_stress_phase("static_tokens", end_waits, 1'b1, 1'b1, 1'b1, 3000);
  wake_stress_phase("static_from_fetch", end_waits, 1'b1, 1'b0, 1'b0, 2000);
  wake_stress_phase("dynamic_tokens", end_waits, 1'b0, 1'b1, 1'b1, 3000);
  wake_stress_phase("dynamic_from_fetch_tokens", end_waits, 1'b0, 1'b1, 1'b0, 2000);
endtask

// Two parked wait bundles in a row in a buffered loop, in static mode so that the timing model
// checks every cycle. Every pair of parks gets exactly two wakes, so a lost wake hangs the front
// end until the watchdog fires. Kind 0: body [wait, wait, plain] with decode held on the first
// wait bundle while both wakes come. Kind 1: the same body with decode ready, and both wakes after
// the first wait bundle is delivered, so the second comes while the replay leaves its park. Kind 2:
// body [wait, plain, wait] where the loop end parks the front end in the first iteration and the
// replayed loop start parks right after it, with decode held on the loop end.
task automatic test_wake_replay_pairs();
  gen_cfg     cfg;
  bundle_desc b;
  bundle_desc setup;
  bundle_desc first_wait;
  bundle_desc second_wait;
  bundle_desc held;
  int         first;
  int         from;
  int         next;
  int         served;
  cfg = default_cfg();
  served = 0;
  for (int kind = 0; kind < 3; kind++) begin
    prog = new();
    for (int i = 0; i < 3; i++) void'(prog.plain_bundle(cfg));
    setup = prog.loop_setup(cfg, rng_range(3, 5), 1'b1);
    first = prog.bundles.size();
    first_wait = prog.plain_bundle(cfg);
    first_wait.wait_kind = WAIT_FRAME;
    if (kind == 2) begin
      void'(prog.plain_bundle(cfg));
      second_wait = prog.plain_bundle(cfg);
      second_wait.wait_kind = WAIT_SLEEP;
    end else begin
      second_wait = prog.plain_bundle(cfg);
      second_wait.wait_kind = WAIT_SLEEP;
      void'(prog.plain_bundle(cfg));
    end
    setup.loop_body = prog.bundles.size() - first;
    repeat (2) void'(prog.plain_bundle(cfg));
    b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
    b.target_index = 0;
    prog.main_count = prog.bundles.size();
    prog.place(TCM_BASE + 32'h3800 + 2 * rng_range(0, 7));
    held = (kind == 2) ? second_wait : first_wait;

    use_core_defaults();
    u_core.auto_wake = 1'b0;
    u_core.watchdog_limit = 1000;
    u_core.hold_addr <= held.addr;
    u_core.hold_en <= (kind != 1);
    loop_bring_up(1'b1);
    // the loop start of the first run of kind 2 has no wait bundle before it
    if (kind == 2) u_core.pulse_wake();
    from = 0;
    for (int n = 0; n < 40; n++) begin
      next = present_index(held.addr, from);
      while (next < 0) begin
        @(posedge clk);
        next = present_index(held.addr, from);
      end
      from = next + 1;
      if (kind == 1) begin
        wait_delivered(held.addr);
        repeat (rng_range(0, 2)) @(posedge clk);
        u_core.pulse_wake();
        repeat (rng_range(0, 2)) @(posedge clk);
        u_core.pulse_wake();
      end else begin
        repeat (rng_range(1, 2)) @(posedge clk);
        u_core.pulse_wake();
        repeat (rng_range(0, 2)) @(posedge clk);
        u_core.pulse_wake();
        repeat (rng_range(0, 3)) @(posedge clk);
        u_core.hold_en <= 1'b0;
        wait_delivered(held.addr);
        u_core.hold_en <= 1'b1;
      end
      served++;
    end
    u_core.hold_en <= 1'b0;
    u_core.auto_wake = 1'b1;
    run_until_checked(u_core.checked + 20);
    check_loop_predictions($sformatf("wake_replay_pairs_%0d", kind));
    stop_core();
    repeat (4) @(posedge clk);
  end
  tb_measure("wake_replay_pairs_runs", $sformatf("%0d", served));
endtask

task automatic run_wake_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "wake_stress":      fork test_wake_stress(1'b1); join
    "wake_stress_body": fork test_wake_stress(1'b0); join
    "wake_replay_pairs": fork test_wake_replay_pairs(); join
    default: found = 1'b0;
  endcase
endtask
