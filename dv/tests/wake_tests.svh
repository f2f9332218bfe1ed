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
    "wake_restart_fall_through": fork test_wake_restart_fall_through(); join
    "wake_limit_fall_through": fork test_wake_limit_fall_through(); join
    "wake_drop_pair": fork test_wake_drop_pair(); join
    default: found = 1'b0;
  endcase
endtask

// Stimulus steps for the next test. Each is called at a falling edge and returns the cycle it
// planned: a wake or a redirect set up at the falling edge of cycle c is sampled in cycle c+2,
// and ready raised there is sampled in cycle c+1.

task automatic restart_wait_until(input longint unsigned at);
  while (u_core.cycle < at) @(negedge clk);
endtask

task automatic restart_wake_in(input longint unsigned at, output longint unsigned planned);
  if (at < u_core.cycle + 2) tb_fail($sformatf("wake for cycle %0d planned in cycle %0d", at, u_core.cycle));
  restart_wait_until(at - 2);
  u_core.wake_request = 1'b1;
  planned = at;
endtask

task automatic restart_wait_presented(input int unsigned addr, input int from, output int index);
  index = present_index(addr, from);
  while (index < 0) begin
    @(negedge clk);
    index = present_index(addr, from);
  end
endtask

// A wait bundle W at the end of a buffered loop whose capture was dropped by a jump in the body,
// so its delivery in cycle d takes a loop restart. The fall-through F is a wait bundle too. Decode
// holds W, so a wake releases W's park, F is cut and parks the front end again behind W, and the
// restart then drops F. The loop start must come in cycle d+4. A wake that released F's park,
// latched before the park began, in a parked cycle or in cycle d, is set in the latch again, and
// a wake after d is latched, so in every such case the W of the next run parks and releases at
// once. Without it, or after a redirect that dropped W and F with only W released, that park needs
// a wake of its own. The timing model checks the cycle of every bundle as well.
task automatic test_wake_restart_fall_through();
  gen_cfg          cfg;
  bundle_desc      b;
  bundle_desc      setup;
  bundle_desc      start;
  bundle_desc      loop_end;
  bundle_desc      fall;
  bundle_desc      tail;
  int              first;
  int              index;
  int              from;
  int              kind;
  int              served[6];
  bit              early;
  bit              fall_early;
  bit              latched;
  longint unsigned presented;
  longint unsigned released;
  longint unsigned fall_parked;
  longint unsigned delivered;
  longint unsigned second;
  longint unsigned redirected;
  longint unsigned early_wake;
  longint unsigned fall_wake;
  longint unsigned at;

  // setup, [jump to lead, lead, W], F, tail, jump back
  cfg = default_cfg();
  prog = new();
  for (int i = 0; i < 3; i++) void'(prog.plain_bundle(cfg));
  setup = prog.loop_setup(cfg, 2, 1'b1);
  first = prog.bundles.size();
  start = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  start.target_index = first + 1;
  void'(prog.plain_bundle(cfg));
  loop_end = prog.plain_bundle(cfg);
  loop_end.wait_kind = WAIT_FRAME;
  setup.loop_body = prog.bundles.size() - first;
  fall = prog.plain_bundle(cfg);
  fall.wait_kind = WAIT_SLEEP;
  tail = prog.plain_bundle(cfg);
  b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  b.target_index = 0;
  prog.main_count = prog.bundles.size();
  prog.place(TCM_BASE + 32'h3C00 + 2 * rng_range(0, 7));

  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.resolve_max = 2;
  u_core.watchdog_limit = 1000;
  u_core.hold_addr = loop_end.addr;
  u_core.hold_en = 1'b1;
  loop_bring_up(1'b1);
  foreach (served[i]) served[i] = 0;
  from = 0;

  // Kind 0 gives F no wake, 1 latches one before F parks, 2 gives it while F is parked, 3 in
  // cycle d and 4 after d. Kind 5 redirects to W while W waits for decode and F is parked.
  for (int n = 0; n < 24; n++) begin
    kind = n % 6;
    early = (n / 6) % 2;
    fall_early = (n / 12) % 2;
    @(negedge clk);

    // restart run: W released while decode holds it, by a wake latched before its park or later
    if (early) restart_wake_in(u_core.cycle + 2, early_wake);
    restart_wait_presented(loop_end.addr, from, index);
    presented = u_core.present_log[index].cycle;
    if (early) begin
      if (early_wake >= presented) tb_fail($sformatf("run %0d: early wake in cycle %0d, W presented in %0d", n, early_wake, presented));
      released = presented;
    end else begin
      restart_wake_in(presented + rng_range(2, 3), released);
    end
    fall_parked = released + 3;
    delivered = fall_parked + rng_range(1, 3);

    if (kind == 5) begin
      // W was released, F not, so the redirect sets the latch and W takes it when it comes back
      restart_wait_until(fall_parked + rng_range(0, 2) - 2);
      if (u_core.pending.size() != 0 || model.pc() != loop_end.addr) begin
        tb_fail($sformatf("run %0d: redirect to W planned with %0d bundles unresolved", n, u_core.pending.size()));
      end
      u_core.redirect_request_target = loop_end.addr;
      u_core.redirect_request = 1'b1;
      redirected = u_core.cycle + 2;
      restart_wait_presented(loop_end.addr, index + 1, index);
      presented = u_core.present_log[index].cycle;
      if (presented != redirected + 4) begin
        tb_fail($sformatf("run %0d: W presented in cycle %0d after the redirect in %0d, expected %0d", n, presented,
                          redirected, redirected + 4));
      end
      released = presented;
      fall_parked = released + 3;
      delivered = fall_parked + rng_range(1, 3);
    end

    // wakes for F before or in cycle d
    case (kind)
      1: begin
        at = released + rng_range(1, 2);
        if (at < u_core.cycle + 2) at = u_core.cycle + 2;
        restart_wake_in(at, second);
      end
      2: restart_wake_in(longint'(rng_range(int'(fall_parked), int'(delivered - 1))), second);
      3: restart_wake_in(delivered, second);
      default: ;
    endcase

    // deliver W in cycle d
    restart_wait_until(delivered - 1);
    u_core.hold_en = 1'b0;
    if (kind == 4) restart_wake_in(delivered + rng_range(1, 3), second);
    restart_wait_until(delivered + 5);
    index = u_core.deliver_log.size() - 1;
    while (index >= 0 && u_core.deliver_log[index].addr != loop_end.addr) index--;
    if (index < 0 || u_core.deliver_log[index].cycle != delivered) begin
      tb_fail($sformatf("run %0d: W not delivered in cycle %0d", n, delivered));
    end
    index = present_after(delivered);
    if (index < 0 || u_core.present_log[index].addr != start.addr || u_core.present_log[index].cycle != delivered + 4) begin
      tb_fail($sformatf("run %0d kind %0d: W delivered in cycle %0d, loop start 0x%08h expected in cycle %0d", n, kind,
                        delivered, start.addr, delivered + 4));
    end

    // second run, the loop exit: W parks and is released by the latch or by a wake of its own
    latched = kind >= 1 && kind <= 4;
    restart_wait_presented(loop_end.addr, index + 1, index);
    presented = u_core.present_log[index].cycle;
    if (latched) begin
      released = presented;
    end else begin
      restart_wait_until(presented + 3 + rng_range(0, 2));
      if (present_after(presented) >= 0) begin
        tb_fail($sformatf("run %0d kind %0d: bundle presented after W in cycle %0d without a wake", n, kind, presented));
      end
      restart_wake_in(u_core.cycle + 2, released);
    end

    // F comes three cycles after the release and needs a wake of its own
    if (fall_early) begin
      at = released + rng_range(1, 3);
      if (at < u_core.cycle + 2) at = u_core.cycle + 2;
      restart_wake_in(at, fall_wake);
    end
    restart_wait_presented(fall.addr, index + 1, index);
    if (u_core.present_log[index].cycle != released + 3) begin
      tb_fail($sformatf("run %0d kind %0d: F presented in cycle %0d, W released in %0d", n, kind,
                        u_core.present_log[index].cycle, released));
    end
    if (fall_early) begin
      if (fall_wake < released + 3) fall_wake = released + 3;
    end else begin
      restart_wait_until(released + 3 + rng_range(0, 2));
      if (present_after(released + 3) >= 0) tb_fail($sformatf("run %0d: bundle presented after F without a wake", n));
      restart_wake_in(u_core.cycle + 2, fall_wake);
    end
    restart_wait_presented(tail.addr, index + 1, index);
    if (u_core.present_log[index].cycle != fall_wake + 3) begin
      tb_fail($sformatf("run %0d: bundle after F presented in cycle %0d, expected %0d", n,
                        u_core.present_log[index].cycle, fall_wake + 3));
    end
    from = index + 1;
    u_core.hold_en = 1'b1;
    served[kind]++;
  end

  u_core.hold_en = 1'b0;
  u_core.auto_wake = 1'b1;
  run_until_checked(u_core.checked + 20);
  check_loop_predictions("wake_restart_fall_through");
  stop_core();
  repeat (4) @(posedge clk);
  foreach (served[i]) tb_measure($sformatf("wake_restart_fall_through_kind%0d_runs", i), $sformatf("%0d", served[i]));
  tb_measure("wake_restart_fall_through_loop_restarts", $sformatf("%0d", timing.loop_restarts));
  if (timing.loop_restarts < 24) tb_fail($sformatf("%0d loop restarts in 24 runs", timing.loop_restarts));
endtask

// A wait bundle W that is the fall-through of a buffered loop, followed by a plain bundle S, with
// slow resolves so that the in-flight limit often keeps W from being presented after the replay.
// One wake per lap comes during the loop and is latched, so W's park begins at its first
// presentation and takes the latched wake there, and S must come three cycles after W is first
// presented. The timing model checks every other cycle.
task automatic test_wake_limit_fall_through();
  gen_cfg          cfg;
  bundle_desc      b;
  bundle_desc      setup;
  bundle_desc      fall;
  bundle_desc      after;
  int              first;
  int              from;
  int              index;
  int              runs;
  int              limited;
  int              lead;
  int              body;
  int              tail;
  longint unsigned shown;

  cfg = default_cfg();
  runs = 60;
  limited = 0;
  lead = rng_range(1, 4);
  body = rng_range(3, 6);
  tail = rng_range(0, 3);
  prog = new();
  for (int i = 0; i < lead; i++) void'(prog.plain_bundle(cfg));
  setup = prog.loop_setup(cfg, rng_range(2, 5), 1'b1);
  first = prog.bundles.size();
  for (int i = 0; i < body; i++) void'(prog.plain_bundle(cfg));
  setup.loop_body = prog.bundles.size() - first;
  fall = prog.plain_bundle(cfg);
  fall.wait_kind = rng_chance(50) ? WAIT_SLEEP : WAIT_FRAME;
  after = prog.plain_bundle(cfg);
  for (int i = 0; i < tail; i++) void'(prog.plain_bundle(cfg));
  b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  b.target_index = 0;
  prog.main_count = prog.bundles.size();
  prog.place(TCM_BASE + 32'h3400 + 2 * rng_range(0, 7));

  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.watchdog_limit = 1000;
  loop_bring_up(1'b1);
  from = 0;
  for (int n = 0; n < runs; n++) begin
    u_core.resolve_min = rng_range(17, 30);
    u_core.resolve_max = u_core.resolve_min;
    restart_wait_presented(setup.addr, from, index);
    repeat (rng_range(0, 1)) @(posedge clk);
    u_core.pulse_wake();
    restart_wait_presented(fall.addr, index + 1, index);
    shown = u_core.present_log[index].cycle;
    if (u_core.present_log[index - 1].cycle + 1 < shown) limited++;
    restart_wait_presented(after.addr, index + 1, index);
    if (u_core.present_log[index].cycle != shown + 3) begin
      tb_fail($sformatf("run %0d: W presented in cycle %0d, the bundle after it in %0d, expected %0d", n, shown,
                        u_core.present_log[index].cycle, shown + 3));
    end
    from = index + 1;
  end

  u_core.auto_wake = 1'b1;
  run_until_checked(u_core.checked + 20);
  check_loop_predictions("wake_limit_fall_through");
  stop_core();
  repeat (4) @(posedge clk);
  tb_measure("wake_limit_fall_through_runs", $sformatf("%0d", runs));
  tb_measure("wake_limit_fall_through_held_by_limit", $sformatf("%0d", limited));
  if (limited == 0) tb_fail("the in-flight limit never held W after the replay");
endtask

// Two released wait bundles dropped by one redirect

// Addresses of the next test's program: the bundle the redirect resolves, the two wait bundles
// and the bundle after them, and how many times a lap passes them.
typedef struct {
  int unsigned resolved;
  int unsigned first_wait;
  int unsigned second_wait;
  int unsigned successor;
  int          runs;
} drop_pair_shape_t;

// How the next wake after the redirect meets the parks of the re-executed wait bundles
typedef enum int {
  DROP_WAKE_NONE,     // no wake until the second wait bundle is presented again
  DROP_WAKE_LOST,     // the latch is already set, so the wake adds nothing
  DROP_WAKE_LATCHED,  // latched between the first release and the second park
  DROP_WAKE_RELEASE,  // in a parked cycle of the second wait bundle
  DROP_WAKE_AFTER     // under backpressure, some cycles after the second one is presented
} drop_wake_e;

int unsigned drop_pair_agains;
int unsigned drop_pair_completes;
int unsigned drop_pair_modes[3];
int unsigned drop_pair_wakes[5];

// Lead bundles, then resolved, first_wait, second_wait, successor and up to two more, either
// straight or as the body of a buffered loop, then a tail and a jump back to the start.
function automatic void drop_pair_program(input bit looped, input int unsigned start, input wait_kind_e first_kind,
                                          input wait_kind_e second_kind, output drop_pair_shape_t shape);
  gen_cfg     cfg;
  bundle_desc b;
  bundle_desc setup;
  bundle_desc resolved;
  bundle_desc first_wait;
  bundle_desc second_wait;
  bundle_desc successor;
  int         first;
  int         count;

  cfg = default_cfg();
  prog = new();
  count = rng_range(2, 4);
  for (int i = 0; i < count; i++) void'(prog.plain_bundle(cfg));
  if (looped) setup = prog.loop_setup(cfg, rng_range(3, 5), 1'b1);
  first = prog.bundles.size();
  resolved = prog.plain_bundle(cfg);
  first_wait = prog.plain_bundle(cfg);
  first_wait.wait_kind = first_kind;
  second_wait = prog.plain_bundle(cfg);
  second_wait.wait_kind = second_kind;
  successor = prog.plain_bundle(cfg);
  count = rng_range(0, 2);
  for (int i = 0; i < count; i++) void'(prog.plain_bundle(cfg));
  if (looped) setup.loop_body = prog.bundles.size() - first;

  // the straight tail keeps the next lap's wait bundles out of reach of the redirect
  count = looped ? rng_range(2, 4) : rng_range(10, 14);
  for (int i = 0; i < count; i++) void'(prog.plain_bundle(cfg));
  b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  b.target_index = 0;
  prog.main_count = prog.bundles.size();
  prog.place(start);

  shape.resolved = resolved.addr;
  shape.first_wait = first_wait.addr;
  shape.second_wait = second_wait.addr;
  shape.successor = successor.addr;
  shape.runs = looped ? int'(setup.loop_count) : 1;
endfunction

// Delivery of addr in a cycle after the given one, seen at the falling edge of its cycle
task automatic drop_pair_delivered(input int unsigned addr, input longint unsigned after, output longint unsigned at);
  forever begin
    for (int i = u_core.deliver_log.size() - 1; i >= 0 && u_core.deliver_log[i].cycle > after; i--) begin
      if (u_core.deliver_log[i].addr == addr) begin
        at = u_core.deliver_log[i].cycle;
        return;
      end
    end
    @(negedge clk);
  end
endtask

// One pass of the two wait bundles, each released by a wake in a parked cycle
task automatic drop_pair_serve(input drop_pair_shape_t shape, input bit exact, inout int from);
  int              first;
  int              second;
  longint unsigned first_wake;
  longint unsigned second_wake;
  restart_wait_presented(shape.first_wait, from, first);
  restart_wake_in(u_core.cycle + 2 + rng_range(0, 2), first_wake);
  restart_wait_presented(shape.second_wait, first + 1, second);
  if (second != first + 1) tb_fail("wake_drop_pair: a bundle presented between the two wait bundles");
  if (exact && u_core.present_log[second].cycle != first_wake + 3) begin
    tb_fail($sformatf("wake_drop_pair: second wait bundle presented in cycle %0d, wake in %0d", u_core.present_log[second].cycle,
                      first_wake));
  end
  restart_wake_in(u_core.cycle + 2 + rng_range(0, 2), second_wake);
  from = second + 1;
endtask

// Execute resolves the bundle before the wait bundles in cycle at, with a re-execute or as
// completed, and the redirect drops everything after it.
task automatic drop_pair_redirect(input longint unsigned at, input bit again, input int unsigned resolved);
  restart_wait_until(at - 2);
  if (u_core.pending.size() == 0 || u_core.pending[0].addr != resolved || u_core.pending[0].wrong_path) begin
    tb_fail($sformatf("wake_drop_pair: bundle 0x%08h is not the oldest unresolved one for the redirect in cycle %0d", resolved,
                      at));
  end
  u_core.pending[0].resolve_at = at;
  if (again) u_core.again_permille = 1000;
  else u_core.completed_redirect_permille = 1000;
  @(negedge clk);
  u_core.again_permille = 0;
  u_core.completed_redirect_permille = 0;
  if (u_core.last_redirect != at) tb_fail($sformatf("wake_drop_pair: redirect in cycle %0d, planned for %0d", u_core.last_redirect, at));
endtask

// The pass that the redirect drops. Both wait bundles are delivered, and released unless mode 2
// leaves the second one parked. Mode 1 releases it with a wake in the redirect cycle. With decode
// always ready (exact) every cycle after the redirect r is checked against the specification:
// the target in r+4, the first wait bundle in a = r+4 or r+5 releasing on the latch there, the
// second in a+3, and the successor three cycles after the wake that releases the second park.
task automatic drop_pair_target(input drop_pair_shape_t shape, input bit exact, inout int from);
  int              index;
  int              first;
  int              second;
  int              target;
  int              successor;
  int              mode;
  bit              again;
  bit              found;
  drop_wake_e      next_kind;
  longint unsigned seen;
  longint unsigned first_wake;
  longint unsigned second_wake;
  longint unsigned second_shown;
  longint unsigned redirect_at;
  longint unsigned next_wake;
  longint unsigned earliest;
  longint unsigned shown_again;
  longint unsigned expected;
  longint unsigned extra_wake;
  string           label;

  // hold the resolve of the bundle before the wait bundles
  drop_pair_delivered(shape.resolved, u_core.cycle - 1, seen);
  found = 1'b0;
  foreach (u_core.pending[i]) begin
    if (u_core.pending[i].addr == shape.resolved && !u_core.pending[i].wrong_path) begin
      u_core.pending[i].resolve_at = u_core.cycle + 1_000_000;
      found = 1'b1;
    end
  end
  if (!found) tb_fail("wake_drop_pair: the bundle before the wait bundles resolved before it could be held");

  // both wait bundles parked and delivered, the first released, the second as the mode says
  restart_wait_presented(shape.first_wait, from, first);
  restart_wake_in(u_core.cycle + 2 + rng_range(0, 2), first_wake);
  restart_wait_presented(shape.second_wait, first + 1, second);
  second_shown = u_core.present_log[second].cycle;
  if (second != first + 1) tb_fail("wake_drop_pair: a bundle presented between the two wait bundles");
  if (exact && second_shown != first_wake + 3) begin
    tb_fail($sformatf("wake_drop_pair: second wait bundle presented in cycle %0d, wake in %0d", second_shown, first_wake));
  end
  drop_pair_delivered(shape.second_wait, second_shown - 1, seen);

  again = rng_chance(50);
  index = rng_range(0, 3);
  mode = (index < 2) ? 0 : index - 1;
  case (mode)
    0: begin
      second_wake = u_core.cycle + 2 + rng_range(0, 2);
      redirect_at = second_wake + rng_range(1, 4);
    end
    1: begin
      redirect_at = u_core.cycle + 2 + rng_range(0, 2);
      second_wake = redirect_at;
    end
    default: begin
      redirect_at = u_core.cycle + 2 + rng_range(0, 3);
      second_wake = 0;
    end
  endcase
  shown_again = redirect_at + 4 + again;

  // The next wake. A wake up to the first wait bundle's first parked cycle finds the latch set
  // already, before the redirect as well, and one before the second wait bundle's release would
  // be its own release.
  earliest = (mode == 0) ? ((second_wake + 1 > redirect_at - 2) ? second_wake + 1 : redirect_at - 2) : redirect_at + 1;
  index = rng_range(0, 99);
  next_wake = 0;
  if (exact) begin
    if (index < 15) begin
      next_kind = DROP_WAKE_NONE;
    end else if (index < 50) begin
      next_kind = DROP_WAKE_LOST;
      next_wake = longint'(rng_range(int'(earliest), int'(shown_again)));
    end else if (index < 75) begin
      next_kind = DROP_WAKE_LATCHED;
      next_wake = shown_again + rng_range(1, 2);
    end else begin
      next_kind = DROP_WAKE_RELEASE;
      next_wake = shown_again + rng_range(3, 6);
    end
  end else begin
    if (index < 25) begin
      next_kind = DROP_WAKE_NONE;
    end else if (index < 60 && mode == 0) begin
      next_kind = DROP_WAKE_LOST;
      next_wake = longint'(rng_range(int'(earliest), int'(redirect_at)));
    end else begin
      next_kind = DROP_WAKE_AFTER;
    end
  end
  label = $sformatf("wake_drop_pair (%s, %s, second wait bundle %s, next wake %s)", again ? "re-execute" : "completed",
                    exact ? "decode ready" : "backpressure",
                    (mode == 0) ? "released" : (mode == 1) ? "released with the redirect" : "parked",
                    (next_kind == DROP_WAKE_NONE) ? "none" : (next_kind == DROP_WAKE_AFTER) ? "after it" :
                    $sformatf("%0d cycles from the redirect", int'(next_wake) - int'(redirect_at)));
  if (u_core.trace) $display("%s: redirect planned in cycle %0d", label, redirect_at);

  // wakes and the redirect in cycle order
  if (mode == 0) restart_wake_in(second_wake, second_wake);
  if (next_wake != 0 && next_wake <= redirect_at) restart_wake_in(next_wake, next_wake);
  if (mode == 1) restart_wake_in(redirect_at, second_wake);
  drop_pair_redirect(redirect_at, again, shape.resolved);
  if (next_wake > redirect_at) restart_wake_in(next_wake, next_wake);

  // the target, then the first wait bundle, which leaves its park on the latch
  while (present_after(redirect_at) < 0) @(negedge clk);
  target = present_after(redirect_at);
  if (u_core.present_log[target].addr != (again ? shape.resolved : shape.first_wait)) begin
    tb_fail($sformatf("%s: 0x%08h presented first after the redirect", label, u_core.present_log[target].addr));
  end
  if (exact && u_core.present_log[target].cycle != redirect_at + 4) begin
    tb_fail($sformatf("%s: first bundle in cycle %0d after the redirect in %0d, expected %0d", label,
                      u_core.present_log[target].cycle, redirect_at, redirect_at + 4));
  end
  restart_wait_presented(shape.first_wait, target, first);
  if (first != target + int'(again)) tb_fail($sformatf("%s: first wait bundle not next after the target", label));
  if (exact && u_core.present_log[first].cycle != shown_again) begin
    tb_fail($sformatf("%s: first wait bundle in cycle %0d, expected %0d", label, u_core.present_log[first].cycle, shown_again));
  end
  restart_wait_presented(shape.second_wait, first + 1, second);
  second_shown = u_core.present_log[second].cycle;
  if (second != first + 1) tb_fail($sformatf("%s: a bundle presented between the two wait bundles", label));
  if (exact && second_shown != u_core.present_log[first].cycle + 3) begin
    tb_fail($sformatf("%s: first wait bundle in cycle %0d did not leave its park on the latch, second in cycle %0d, expected %0d",
                      label, u_core.present_log[first].cycle, second_shown, u_core.present_log[first].cycle + 3));
  end

  // The latch holds one wake, so the second wait bundle waits for a wake of its own unless the
  // next wake came after the first release.
  expected = 0;
  earliest = 0;
  if (exact && next_kind == DROP_WAKE_LATCHED) begin
    expected = second_shown + 3;
  end else if (exact && next_kind == DROP_WAKE_RELEASE) begin
    expected = next_wake + 3;
  end else if (next_kind == DROP_WAKE_AFTER) begin
    restart_wake_in(u_core.cycle + 2 + rng_range(0, 2), next_wake);
    earliest = next_wake + 3;
  end else begin
    restart_wait_until(u_core.cycle + 3 + rng_range(0, 2));
    if (present_after(second_shown) >= 0) begin
      tb_fail($sformatf("%s: 0x%08h presented in cycle %0d after the second wait bundle (cycle %0d) without a wake of its own",
                        label, u_core.present_log[present_after(second_shown)].addr,
                        u_core.present_log[present_after(second_shown)].cycle, second_shown));
    end
    restart_wake_in(u_core.cycle + 2, extra_wake);
    if (exact) expected = extra_wake + 3;
    else earliest = extra_wake + 3;
  end
  restart_wait_presented(shape.successor, second + 1, successor);
  if (successor != second + 1) tb_fail($sformatf("%s: a bundle presented between the second wait bundle and its successor", label));
  if (exact && u_core.present_log[successor].cycle != expected) begin
    tb_fail($sformatf("%s: successor in cycle %0d, expected %0d (redirect %0d, second wait bundle %0d)", label,
                      u_core.present_log[successor].cycle, expected, redirect_at, second_shown));
  end
  if (!exact && u_core.present_log[successor].cycle < earliest) begin
    tb_fail($sformatf("%s: successor in cycle %0d, before %0d", label, u_core.present_log[successor].cycle, earliest));
  end
  from = successor + 1;

  if (again) drop_pair_agains++;
  else drop_pair_completes++;
  drop_pair_modes[mode]++;
  drop_pair_wakes[int'(next_kind)]++;
endtask

// One program, a lap to warm up and then laps with one dropped pass each. A buffered loop drops
// a replayed pass, or now and then its first pass, which is fetched while it is captured.
task automatic drop_pair_phase(input string label, input bit looped, input bit external, input bit backpressure,
                               input wait_kind_e first_kind, input wait_kind_e second_kind, input int laps);
  drop_pair_shape_t shape;
  int               from;
  int               target;
  bit               encrypted;
  bit               exact;
  drop_pair_program(looped, external ? XIP_BASE + 32'h200 + 2 * rng_range(0, 15) : TCM_BASE + 32'h2C00 + 2 * rng_range(0, 15),
                    first_kind, second_kind, shape);
  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.resolve_min = 2;
  u_core.resolve_max = rng_range(2, 5);
  u_core.watchdog_limit = 600;
  if (external) begin
    encrypted = KEYSTREAM_EN && rng_chance(50);
    xip_clear_env();
    xip_set_region(0, XIP_BASE, XIP_BASE + XIP_PAGE - 1, 1'b1, 1'b1, encrypted, 1'b0, rng32());
    if (encrypted) xip_set_key(0, xip_random_key());
    xip_ext_images = {prog};
    u_xmem.latency_min = 4;
    u_xmem.latency_max = 16;
    xip_setup(prog, 32'd0);
    model.loops_enabled = 1'b1;
    u_core.prog = prog;
  end else begin
    loop_bring_up(1'b1, 1'b1, 1'b0);
  end

  // The program of the previous phase runs on until the reset above, and its bundles can sit at
  // the addresses of this one, so the logs are cleared again before the boot.
  u_core.clear_logs();
  if (external) u_core.redirect(prog.entry);
  else boot_at(prog.entry);
  u_core.ready_percent = backpressure ? rng_range(40, 85) : 100;
  exact = !backpressure;
  drop_pair_agains = 0;
  drop_pair_completes = 0;
  foreach (drop_pair_modes[i]) drop_pair_modes[i] = 0;
  foreach (drop_pair_wakes[i]) drop_pair_wakes[i] = 0;

  @(negedge clk);
  from = 0;
  for (int run = 0; run < shape.runs; run++) drop_pair_serve(shape, exact && !external, from);
  for (int lap = 0; lap < laps; lap++) begin
    target = (!looped || rng_chance(20)) ? 0 : rng_range(1, shape.runs - 1);
    for (int run = 0; run < shape.runs; run++) begin
      if (run == target) drop_pair_target(shape, exact, from);
      else drop_pair_serve(shape, exact, from);
    end
  end

  u_core.auto_wake = 1'b1;
  run_until_checked(u_core.checked + 20);
  check_loop_predictions({"wake_drop_pair_", label});
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  tb_measure($sformatf("wake_drop_pair_%s_laps", label), $sformatf("%0d", laps));
  tb_measure($sformatf("wake_drop_pair_%s_reexecuted_completed", label),
             $sformatf("%0d/%0d", drop_pair_agains, drop_pair_completes));
  tb_measure($sformatf("wake_drop_pair_%s_second_released_with_redirect_parked", label),
             $sformatf("%0d/%0d/%0d", drop_pair_modes[0], drop_pair_modes[1], drop_pair_modes[2]));
  tb_measure($sformatf("wake_drop_pair_%s_next_wake_none_lost_latched_release_after", label),
             $sformatf("%0d/%0d/%0d/%0d/%0d", drop_pair_wakes[0], drop_pair_wakes[1], drop_pair_wakes[2], drop_pair_wakes[3],
                       drop_pair_wakes[4]));
  if (external) tb_measure($sformatf("wake_drop_pair_%s_external_reads", label), $sformatf("%0d", u_xmem.reads));
endtask

task automatic test_wake_drop_pair();
  drop_pair_phase("tcm_fetch", 1'b0, 1'b0, 1'b0, WAIT_SLEEP, WAIT_FRAME, 16);
  drop_pair_phase("tcm_fetch_backpressure", 1'b0, 1'b0, 1'b1, WAIT_FRAME, WAIT_SLEEP, 16);
  drop_pair_phase("tcm_replay", 1'b1, 1'b0, 1'b0, WAIT_FRAME, WAIT_FRAME, 10);
  drop_pair_phase("tcm_replay_backpressure", 1'b1, 1'b0, 1'b1, WAIT_SLEEP, WAIT_SLEEP, 10);
  if (XIP_EN) begin
    drop_pair_phase("cache_fetch", 1'b0, 1'b1, 1'b0, WAIT_FRAME, WAIT_SLEEP, 12);
    drop_pair_phase("cache_replay", 1'b1, 1'b1, 1'b0, WAIT_SLEEP, WAIT_FRAME, 8);
    drop_pair_phase("cache_fetch_backpressure", 1'b0, 1'b1, 1'b1, WAIT_SLEEP, WAIT_SLEEP, 8);
  end else begin
    tb_measure("wake_drop_pair_cache_phases", "skipped, the build has no external path");
  end
endtask
