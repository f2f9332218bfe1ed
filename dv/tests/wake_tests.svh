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
