// Loop control and loop buffer tests

// directed loop programs

// A loop of a directed program. An item is a plain bundle (null) or a nested loop, so a nested
// loop as the last item shares its end with this one.
class loop_shape;
  int        count = 1;
  bit        buffered = 1'b1;
  loop_shape items[$];
  int        wait_item = -1;
  wait_kind_e wait_kind = WAIT_FRAME;
  int        setup_index;
  int        first_index;
  int        last_index;
endclass

function automatic loop_shape make_loop(input int count, input int bundles, input bit buffered = 1'b1);
  /* verilator no_inline_task */
  loop_shape shape;
  shape = new();
  shape.count = count;
  shape.buffered = buffered;
  for (int i = 0; i < bundles; i++) shape.items.push_back(null);
  return shape;
endfunction

// an outer loop around inner, with lead plain bundles before it and tail after it (0 shares the end)
function automatic loop_shape wrap_loop(input int count, input loop_shape inner, input int lead, input int tail,
                                        input bit buffered = 1'b1);
  /* verilator no_inline_task */
  loop_shape shape;
  shape = make_loop(count, lead, buffered);
  shape.items.push_back(inner);
  for (int i = 0; i < tail; i++) shape.items.push_back(null);
  return shape;
endfunction

// bundles delivered by one run of the loop, its setup not included
function automatic longint unsigned loop_bundles(input loop_shape shape);
  /* verilator no_inline_task */
  longint unsigned body;
  body = 0;
  foreach (shape.items[i]) body += (shape.items[i] == null) ? 1 : 1 + loop_bundles(shape.items[i]);
  return longint'(shape.count) * body;
endfunction

// loop-backs of one run, every level counted
function automatic longint unsigned loop_backs(input loop_shape shape);
  /* verilator no_inline_task */
  longint unsigned inner;
  inner = 0;
  foreach (shape.items[i]) if (shape.items[i] != null) inner += loop_backs(shape.items[i]);
  return longint'(shape.count - 1) + longint'(shape.count) * inner;
endfunction

// Bubbles of the setups of nested loops run from fetch. A setup that loops corrects the front end
// to its start, two bubbles.
function automatic longint unsigned setup_bubbles(input loop_shape shape);
  /* verilator no_inline_task */
  longint unsigned inner;
  inner = 0;
  foreach (shape.items[i]) begin
    if (shape.items[i] != null) inner += ((shape.items[i].count > 1) ? 2 : 0) + setup_bubbles(shape.items[i]);
  end
  return longint'(shape.count) * inner;
endfunction

// bundles of the body as placed, each once
function automatic int loop_body_size(input loop_shape shape);
  /* verilator no_inline_task */
  int size;
  size = 0;
  foreach (shape.items[i]) size += (shape.items[i] == null) ? 1 : 1 + loop_body_size(shape.items[i]);
  return size;
endfunction

function automatic loop_shape innermost(input loop_shape shape);
  /* verilator no_inline_task */
  foreach (shape.items[i]) if (shape.items[i] != null) return innermost(shape.items[i]);
  return shape;
endfunction

function automatic void emit_loop(input gen_cfg cfg, input loop_shape shape);
  /* verilator no_inline_task */
  bundle_desc b;
  b = prog.loop_setup(cfg, shape.count, shape.buffered);
  shape.setup_index = b.index;
  shape.first_index = prog.bundles.size();
  foreach (shape.items[i]) begin
    if (shape.items[i] == null) begin
      b = prog.plain_bundle(cfg);
      if (i == shape.wait_item) b.wait_kind = shape.wait_kind;
    end else begin
      emit_loop(cfg, shape.items[i]);
    end
  end
  shape.last_index = prog.bundles.size() - 1;
  prog.bundles[shape.setup_index].loop_body = prog.bundles.size() - shape.first_index;
endfunction

// Loops one after another with plain bundles between them, then a jump back to the start
function automatic void build_loop_program(input gen_cfg cfg, input loop_shape shapes[$], input int unsigned start);
  bundle_desc b;
  prog = new();
  for (int i = 0; i < 4; i++) void'(prog.plain_bundle(cfg));
  foreach (shapes[i]) begin
    emit_loop(cfg, shapes[i]);
    repeat (rng_range(1, 3)) void'(prog.plain_bundle(cfg));
  end
  b = prog.new_bundle(cfg, 1'b1);
  b.ctrl = CTRL_JUMP;
  b.hint = 1'b1;
  b.target_index = 0;
  prog.main_count = prog.bundles.size();
  prog.place(start);
endfunction

function automatic int unsigned loop_first_addr(input loop_shape shape);
  return prog.bundles[shape.first_index].addr;
endfunction

function automatic int unsigned loop_fall_addr(input loop_shape shape);
  return prog.bundles[shape.last_index + 1].addr;
endfunction

// bring-up with loops in the model, static mode and the loop buffer as asked, then boot
task automatic loop_bring_up(input bit static_all, input bit lbuf_en = 1'b1, input bit boot = 1'b1);
  bring_up(prog, static_all, 1'b0);
  model.loops_enabled = 1'b1;
  if (!lbuf_en) begin
    u_apb.write_expect(REG_CTRL, {29'd0, 1'b0, 1'b1, static_all}, 1'b0);
    model.set_lbuf_en(1'b0);
    check_apb("loop buffer off");
  end
  u_core.timing_check = static_all;
  if (boot) boot_at(prog.entry);
endtask

task automatic wait_delivered_count(input int unsigned addr, input int times);
  int seen;
  int from;
  seen = 0;
  from = u_core.deliver_log.size();
  while (seen < times) begin
    @(posedge clk);
    while (from < u_core.deliver_log.size()) begin
      if (u_core.deliver_log[from].addr == addr) seen++;
      from++;
    end
  end
endtask

task automatic wait_delivered_since(input int unsigned addr, input int from);
  forever begin
    for (int i = from; i < u_core.deliver_log.size(); i++) if (u_core.deliver_log[i].addr == addr) return;
    @(posedge clk);
  end
endtask

// First presentation of addr at or after log index from, or -1
function automatic int present_index(input int unsigned addr, input int from);
  for (int i = from; i < u_core.present_log.size(); i++) begin
    if (u_core.present_log[i].addr == addr) return i;
  end
  return -1;
endfunction

// Measures one run of a loop from the presentation of its first body bundle to that of its
// fall-through. Gaps between presentations must be one cycle, except a non-sequential pair, which
// takes backs_gap (1 for the loop buffer, 2 from fetch), and after a looping setup from fetch,
// three. from moves past the run.
function automatic void measure_loop(input string label, input loop_shape shape, input int backs_gap,
                                     inout int from, output longint unsigned cycles,
                                     output longint unsigned bundles, output int unsigned bad_gaps);
  int              first;
  int              fall;
  int unsigned     addr;
  int unsigned     gap;
  first = present_index(loop_first_addr(shape), from);
  if (first < 0) tb_fail($sformatf("%s: first body bundle 0x%08h never presented", label, loop_first_addr(shape)));
  fall = present_index(loop_fall_addr(shape), first + 1);
  if (fall < 0) tb_fail($sformatf("%s: fall-through 0x%08h never presented", label, loop_fall_addr(shape)));
  cycles = u_core.present_log[fall].cycle - u_core.present_log[first].cycle;
  bundles = fall - first;
  bad_gaps = 0;
  for (int i = first; i < fall; i++) begin
    int unsigned want;
    addr = u_core.present_log[i].addr;
    gap = 32'(u_core.present_log[i+1].cycle - u_core.present_log[i].cycle);
    if (prog.at.exists(addr) && u_core.present_log[i+1].addr == addr + 2 * prog.at[addr].len()) begin
      want = (backs_gap == 2 && prog.at[addr].ctrl == CTRL_LOOP && prog.at[addr].loop_count > 1) ? 3 : 1;
    end else begin
      want = backs_gap;
    end
    if (gap != want) begin
      if (bad_gaps == 0) begin
        $display("%s: %0d cycles from 0x%08h to 0x%08h in cycle %0d, expected %0d", label, gap, addr,
                 u_core.present_log[i+1].addr, u_core.present_log[i+1].cycle, want);
      end
      bad_gaps++;
    end
  end
  from = fall;
endfunction

// Runs a program of loops once and checks each loop's span against its bundles plus one bubble
// per loop-back from fetch
task automatic run_loop_cases(input string label, input loop_shape shapes[$], input bit from_fetch,
                              output longint unsigned worst_extra, output int failures,
                              output longint unsigned spans[$]);
  int              from;
  longint unsigned cycles;
  longint unsigned bundles;
  longint unsigned expected;
  int unsigned     bad_gaps;
  from = 0;
  worst_extra = 0;
  failures = 0;
  spans.delete();
  wait_delivered_count(loop_fall_addr(shapes[shapes.size()-1]), 1);
  repeat (4) @(posedge clk);
  foreach (shapes[k]) begin
    measure_loop($sformatf("%s loop %0d", label, k), shapes[k], from_fetch ? 2 : 1, from, cycles, bundles, bad_gaps);
    expected = loop_bundles(shapes[k]) + (from_fetch ? loop_backs(shapes[k]) + setup_bubbles(shapes[k]) : 0);
    spans.push_back(cycles);
    if (bundles != loop_bundles(shapes[k])) begin
      tb_fail($sformatf("%s loop %0d: %0d bundles presented, the loop runs %0d", label, k, bundles,
                        loop_bundles(shapes[k])));
    end
    if (cycles > expected && cycles - expected > worst_extra) worst_extra = cycles - expected;
    if (cycles != expected || bad_gaps != 0) begin
      failures++;
      $display("%s loop %0d: count %0d, %0d body bundles: %0d cycles for %0d bundles, expected %0d (%0d odd gaps)",
               label, k, shapes[k].count, loop_body_size(shapes[k]), cycles, bundles, expected, bad_gaps);
    end
  end
endtask

function automatic int loop_count_choice(input int k);
  case (k % 3)
    0: return 1;
    1: return 2;
    default: return rng_range(3, 12);
  endcase
endfunction

// nests of depth 2 or 3 that fit the loop buffer; tail 0 shares an end
function automatic loop_shape random_nest(input int depth, input bit buffered);
  loop_shape shape;
  shape = make_loop(loop_count_choice(rng_range(0, 5)), rng_range(1, 8), buffered);
  for (int d = 1; d < depth; d++) begin
    shape = wrap_loop(rng_range(1, 4), shape, rng_range(0, 3), rng_chance(30) ? 0 : rng_range(1, 3), buffered);
  end
  return shape;
endfunction

// zero overhead

task automatic test_loop_zero_overhead();
  gen_cfg          cfg;
  loop_shape       shapes[$];
  longint unsigned worst;
  longint unsigned spans[$];
  int              failures;
  int              total_failures;
  int              straddles;
  loop_shape       longest;

  // one level, N from 1 to 64 with counts 1, 2 and random, then the largest count
  cfg = default_cfg();
  for (int n = 1; n <= 64; n++) shapes.push_back(make_loop(loop_count_choice(n), n));
  longest = make_loop(65535, 1);
  shapes.push_back(longest);
  shapes.push_back(make_loop(rng_range(100, 400), 64));
  build_loop_program(cfg, shapes, TCM_BASE + 32'h400 + 2 * rng_range(0, 7));

  // fall-through bundles that straddle two packets
  straddles = 0;
  foreach (shapes[k]) begin
    if ((loop_fall_addr(shapes[k]) & 32'hF) + 2 * prog.bundles[shapes[k].last_index + 1].len() > 16) straddles++;
  end
  tb_measure("loop_zero_overhead_straddling_fall_throughs", $sformatf("%0d", straddles));
  if (straddles < 5) tb_fail($sformatf("only %0d loops exit into a bundle that straddles two packets", straddles));
  use_core_defaults();
  u_core.watchdog_limit = 400;
  loop_bring_up(1'b0);
  run_loop_cases("depth 1", shapes, 1'b0, worst, failures, spans);
  stop_core();
  total_failures = failures;
  tb_measure("loop_zero_overhead_depth1_loops", $sformatf("%0d", shapes.size()));
  tb_measure("loop_zero_overhead_depth1_extra_cycles_max", $sformatf("%0d", worst));
  tb_measure("loop_zero_overhead_count65535_cycles", $sformatf("%0d", spans[64]));

  // two and three levels, ends shared or not
  for (int depth = 2; depth <= 3; depth++) begin
    shapes.delete();
    for (int k = 0; k < 12; k++) shapes.push_back(random_nest(depth, 1'b1));
    build_loop_program(cfg, shapes, TCM_BASE + 32'h600 + 2 * rng_range(0, 7));
    use_core_defaults();
    loop_bring_up(1'b0);
    run_loop_cases($sformatf("depth %0d", depth), shapes, 1'b0, worst, failures, spans);
    stop_core();
    total_failures += failures;
    tb_measure($sformatf("loop_zero_overhead_depth%0d_loops", depth), $sformatf("%0d", shapes.size()));
    tb_measure($sformatf("loop_zero_overhead_depth%0d_extra_cycles_max", depth), $sformatf("%0d", worst));
  end
  if (XIP_EN) loop_cache_phase(total_failures);
  if (total_failures != 0) tb_fail($sformatf("%0d buffered loops did not take N x M cycles", total_failures));
endtask

// The same from the instruction cache: the first pass fills it, the second is measured
task automatic loop_cache_phase(inout int total_failures);
  gen_cfg          cfg;
  loop_shape       shapes[$];
  int              from;
  longint unsigned cycles;
  longint unsigned bundles;
  int unsigned     bad_gaps;
  longint unsigned worst;
  int              failures;
  cfg = default_cfg();
  shapes.push_back(make_loop(3, 1));
  shapes.push_back(make_loop(2, 7));
  shapes.push_back(make_loop(rng_range(3, 9), 16));
  shapes.push_back(make_loop(2, 64));
  shapes.push_back(random_nest(2, 1'b1));
  shapes.push_back(random_nest(3, 1'b1));
  shapes.push_back(make_loop(3, rng_range(2, 20), 1'b0));
  build_loop_program(cfg, shapes, XIP_BASE + 32'h200 + 2 * rng_range(0, 7));
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 32'h3FFF, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_ext_images = {prog};
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  xip_setup(prog, 32'd0);
  model.loops_enabled = 1'b1;
  u_core.prog = prog;
  u_core.redirect(prog.entry);
  wait_delivered_count(loop_fall_addr(shapes[shapes.size()-1]), 1);
  from = u_core.present_log.size();
  wait_delivered_count(loop_fall_addr(shapes[shapes.size()-1]), 1);
  repeat (4) @(posedge clk);
  stop_core();
  worst = 0;
  failures = 0;
  foreach (shapes[k]) begin
    bit from_fetch;
    from_fetch = k == shapes.size() - 1;
    measure_loop($sformatf("cache loop %0d", k), shapes[k], from_fetch ? 2 : 1, from, cycles, bundles, bad_gaps);
    if (cycles != loop_bundles(shapes[k]) + (from_fetch ? loop_backs(shapes[k]) : 0) || bad_gaps != 0) begin
      failures++;
      $display("cache loop %0d: %0d cycles for %0d bundles (%0d odd gaps)", k, cycles, bundles, bad_gaps);
    end
    if (!from_fetch && cycles - bundles > worst) worst = cycles - bundles;
  end
  tb_measure("loop_zero_overhead_cache_loops", $sformatf("%0d", shapes.size()));
  tb_measure("loop_zero_overhead_cache_extra_cycles_max", $sformatf("%0d", worst));
  tb_measure("loop_zero_overhead_cache_external_reads", $sformatf("%0d", u_xmem.reads));
  check_loop_predictions("loop_zero_overhead_cache");
  total_failures += failures;
endtask

// loops run from fetch: one bubble at every loop-back

task automatic from_fetch_phase(input string label, input loop_shape shapes[$], input bit static_all,
                                input bit lbuf_en, output int failures);
  gen_cfg          cfg;
  longint unsigned worst;
  longint unsigned spans[$];
  cfg = default_cfg();
  build_loop_program(cfg, shapes, TCM_BASE + 32'h800 + 2 * rng_range(0, 7));
  use_core_defaults();
  loop_bring_up(static_all, lbuf_en);
  run_loop_cases(label, shapes, 1'b1, worst, failures, spans);
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  tb_measure($sformatf("loop_from_fetch_%s_loops", label), $sformatf("%0d", shapes.size()));
  tb_measure($sformatf("loop_from_fetch_%s_extra_cycles_max", label), $sformatf("%0d", worst));
  tb_measure($sformatf("loop_from_fetch_%s_mispredicts", label), $sformatf("%0d", u_core.mispredicts));
endtask

task automatic test_loop_from_fetch();
  loop_shape shapes[$];
  int        failures;
  int        total_failures;
  int        long_sizes[$];
  int        sizes[$];
  total_failures = 0;

  // longer than the buffer, and unbuffered at every size
  long_sizes = '{65, 66, 80, 100};
  sizes = '{1, 2, 3, 4, 5, 7, 9, 16, 31, 33, 64};
  foreach (long_sizes[i]) shapes.push_back(make_loop(loop_count_choice(i + 1), long_sizes[i], 1'b0));
  foreach (sizes[i]) shapes.push_back(make_loop(loop_count_choice(i), sizes[i], 1'b0));
  shapes.push_back(make_loop(rng_range(200, 600), rng_range(1, 4), 1'b0));
  for (int k = 0; k < 4; k++) shapes.push_back(random_nest(2 + k % 2, 1'b0));
  from_fetch_phase("unbuffered", shapes, 1'b0, 1'b1, failures);
  total_failures += failures;

  // buffered loops with CTRL.LBUF_EN clear
  shapes.delete();
  for (int k = 0; k < 8; k++) shapes.push_back(make_loop(loop_count_choice(k), rng_range(1, 64), 1'b1));
  for (int k = 0; k < 4; k++) shapes.push_back(random_nest(2 + k % 2, 1'b1));
  from_fetch_phase("lbuf_off", shapes, 1'b0, 1'b0, failures);
  total_failures += failures;

  // the same in static mode, every bundle on the timing model's cycle
  shapes.delete();
  for (int k = 0; k < 8; k++) shapes.push_back(make_loop(loop_count_choice(k), rng_range(1, 80), 1'b0));
  for (int k = 0; k < 4; k++) shapes.push_back(random_nest(2 + k % 2, 1'b0));
  from_fetch_phase("static", shapes, 1'b1, 1'b1, failures);
  total_failures += failures;
  if (total_failures != 0) tb_fail($sformatf("%0d loops from fetch did not take one bubble per loop-back", total_failures));
  loop_dropped_phase();
  loop_lbuf_toggle_phase();
endtask

// CTRL.LBUF_EN written while parked between loops, in static mode: a buffered loop replays or
// runs from fetch as the bit was when its setup was delivered
task automatic loop_lbuf_toggle_phase();
  gen_cfg      cfg;
  loop_shape   shapes[$];
  bit          lbuf;
  int          gaps[$];
  int unsigned wait_addr;
  cfg = default_cfg();
  for (int k = 0; k < 6; k++) shapes.push_back(make_loop(rng_range(3, 5), rng_range(2, 10)));
  build_loop_program(cfg, shapes, TCM_BASE + 32'h3C00 + 2 * rng_range(0, 7));
  foreach (shapes[k]) prog.bundles[shapes[k].last_index + 1].wait_kind = WAIT_FRAME;
  prog.place(prog.base);
  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.watchdog_limit = 2000;
  loop_bring_up(1'b1);
  lbuf = 1'b1;
  foreach (shapes[k]) begin
    wait_addr = loop_fall_addr(shapes[k]);
    wait_delivered_count(wait_addr, 1);
    u_core.drain();
    lbuf = !lbuf;
    u_apb.write_expect(REG_CTRL, {29'd0, lbuf, 1'b1, 1'b1}, 1'b0);
    model.set_lbuf_en(lbuf);
    check_apb("CTRL.LBUF_EN while parked");
    u_core.pulse_wake();
  end
  repeat (20) @(posedge clk);
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  foreach (shapes[k]) gaps.push_back(loop_back_gap(prog.bundles[shapes[k].last_index].addr, loop_first_addr(shapes[k]), 0, 1));
  tb_measure("loop_from_fetch_lbuf_toggle_loop_back_cycles",
             $sformatf("%0d,%0d,%0d,%0d,%0d,%0d", gaps[0], gaps[1], gaps[2], gaps[3], gaps[4], gaps[5]));
  foreach (gaps[k]) begin
    if (gaps[k] != ((k % 2 == 0) ? 1 : 2)) tb_fail($sformatf("loop %0d: first loop-back %0d cycles with CTRL.LBUF_EN %0d", k, gaps[k], k % 2 == 0));
  end
  check_loop_predictions("loop_from_fetch_lbuf_toggle");
endtask

// buffered loops whose capture is dropped (over 64 bundles, a branch or a setup without the
// buffered flag in the body): one loop restart at the first loop-back, then one bubble at every
// loop-back, in static mode
task automatic loop_dropped_phase();
  gen_cfg     cfg;
  loop_shape  shapes[$];
  bundle_desc b;
  int         gaps[$];
  int unsigned end_addr;
  int unsigned start_addr;
  cfg = default_cfg();
  for (int k = 0; k < 6; k++) shapes.push_back(make_loop(rng_range(3, 5), (k < 3) ? rng_range(65, 80) : rng_range(3, 20)));
  for (int k = 6; k < 8; k++) shapes.push_back(wrap_loop(rng_range(3, 5), make_loop(rng_range(1, 3), rng_range(1, 4), 1'b0), 1, 1));
  build_loop_program(cfg, shapes, TCM_BASE + 32'h3400 + 2 * rng_range(0, 7));
  for (int k = 3; k < 6; k++) begin
    b = prog.bundles[shapes[k].first_index + 1];
    b.ctrl = CTRL_BRANCH;
    b.behaviour = BEH_NEVER;
    b.hint = 1'b0;
    b.cmask[b.slots-1] = 1'b0;
    b.target_index = shapes[k].first_index + 2;
  end
  prog.place(prog.base);
  use_core_defaults();
  loop_bring_up(1'b1);
  wait_delivered_count(loop_fall_addr(shapes[shapes.size()-1]), 1);
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  foreach (shapes[k]) begin
    end_addr = prog.bundles[shapes[k].last_index].addr;
    start_addr = loop_first_addr(shapes[k]);
    gaps.push_back(loop_back_gap(end_addr, start_addr, 0, 1));
    gaps.push_back(loop_back_gap(end_addr, start_addr, 0, 2));
  end
  tb_measure("loop_from_fetch_dropped_first_loop_back_cycles",
             $sformatf("%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d", gaps[0], gaps[2], gaps[4], gaps[6], gaps[8], gaps[10],
                       gaps[12], gaps[14]));
  tb_measure("loop_from_fetch_dropped_second_loop_back_cycles",
             $sformatf("%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d", gaps[1], gaps[3], gaps[5], gaps[7], gaps[9], gaps[11],
                       gaps[13], gaps[15]));
  tb_measure("loop_from_fetch_dropped_captures", $sformatf("%0d", timing.captures_dropped));
  check_loop_predictions("loop_from_fetch_dropped");
endtask

// two and three levels sharing one end, counts 1 and 2

task automatic test_loop_shared_end();
  loop_shape       shapes[$];
  gen_cfg          cfg;
  int              failures;
  int              total_failures;
  longint unsigned worst;
  longint unsigned spans[$];
  total_failures = 0;
  cfg = default_cfg();
  for (int mode = 0; mode < 4; mode++) begin
    bit buffered;
    bit static_all;
    buffered = mode[0];
    static_all = mode[1];
    shapes.delete();
    for (int c = 0; c < 4; c++) begin
      shapes.push_back(wrap_loop(1 + c[1], make_loop(1 + c[0], rng_range(1, 5), buffered), rng_range(0, 2), 0, buffered));
    end
    for (int c = 0; c < 8; c++) begin
      shapes.push_back(wrap_loop(1 + c[2], wrap_loop(1 + c[1], make_loop(1 + c[0], rng_range(1, 4), buffered),
                                                     rng_range(0, 2), 0, buffered), rng_range(0, 2), 0, buffered));
    end
    // a level left behind makes the next nest's setups fault
    build_loop_program(cfg, shapes, TCM_BASE + 32'hA00 + 2 * rng_range(0, 7));
    use_core_defaults();
    loop_bring_up(static_all);
    run_loop_cases($sformatf("%s%s", buffered ? "buffered" : "from_fetch", static_all ? "_static" : ""),
                   shapes, !buffered, worst, failures, spans);
    stop_core();
    repeat (4) @(posedge clk);
    u_core.timing_check = 1'b0;
    total_failures += failures;
    tb_measure($sformatf("loop_shared_end_%s%s_extra_cycles_max", buffered ? "buffered" : "from_fetch",
                         static_all ? "_static" : ""), $sformatf("%0d", worst));
  end
  if (total_failures != 0) tb_fail($sformatf("%0d loops with shared ends took the wrong number of cycles", total_failures));
endtask

// shared checks and random loop programs

function automatic void check_loop_predictions(input string label);
  tb_measure($sformatf("%s_loop_mispredicts", label), $sformatf("%0d", u_core.loop_mispredicts));
  if (u_core.loop_mispredicts != 0) begin
    tb_fail($sformatf("%s: %0d bundles without a transfer were delivered with a wrong pred_next", label,
                      u_core.loop_mispredicts));
  end
endfunction

function automatic gen_cfg loop_random_cfg(input bit branches);
  gen_cfg cfg;
  cfg = default_cfg();
  cfg.loops_en = 1'b1;
  cfg.main_bundles = rng_range(30, 80);
  cfg.functions = rng_range(1, 4);
  cfg.pct_loop = rng_range(15, 35);
  cfg.pct_branch = branches ? rng_range(4, 12) : 0;
  cfg.pct_call = branches ? rng_range(0, 4) : 0;
  cfg.pct_wait = rng_range(0, 2);
  cfg.pct_indirect = 0;
  cfg.pct_illegal = 0;
  cfg.loop_max_items = rng_range(3, 10);
  return cfg;
endfunction

function automatic void loop_core_random(input int ready_low, input int redirect_permille);
  u_core.ready_percent = rng_chance(20) ? rng_range(ready_low, 40) : rng_range(50, 100);
  u_core.resolve_min = 1;
  u_core.resolve_max = rng_range(2, 12);
  u_core.interrupt_permille = redirect_permille;
  u_core.again_permille = 2 * redirect_permille;
  u_core.completed_redirect_permille = 2 * redirect_permille;
  u_core.interrupt_anywhere_percent = 0;
  u_core.wake_max = 12;
  u_core.spurious_wake_permille = rng_range(0, 2);
  u_core.watchdog_limit = 2000;
endfunction

function automatic void loop_run_measures(input string label);
  /* verilator no_inline_task */
  tb_measure($sformatf("%s_bundles", label), $sformatf("%0d", u_core.checked));
  tb_measure($sformatf("%s_mispredicts", label), $sformatf("%0d", u_core.mispredicts));
  tb_measure($sformatf("%s_redirects", label), $sformatf("%0d", u_core.interrupts + u_core.agains + u_core.completed_redirects));
  tb_measure($sformatf("%s_wakes", label), $sformatf("%0d", u_core.wakes));
endfunction

// random programs with nested loops, dynamic mode

// An interrupt handler with a loop of its own, ending in a bundle whose delivery makes the core
// return, then a jump to itself
function automatic void add_loop_handler(input gen_cfg cfg, output int first, output int last);
  bundle_desc b;
  loop_shape  shape;
  first = prog.bundles.size();
  void'(prog.plain_bundle(cfg));
  shape = make_loop(rng_range(1, 3), rng_range(1, 4), rng_chance(70));
  emit_loop(cfg, shape);
  void'(prog.plain_bundle(cfg));
  last = prog.bundles.size();
  void'(prog.plain_bundle(cfg));
  b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  b.target_index = b.index;
endfunction

task automatic test_loop_random();
  gen_cfg      cfg;
  int unsigned start;
  int          handler_first;
  int          handler_last;
  cfg = loop_random_cfg(1'b1);
  prog = new();
  start = rng_chance(50) ? TCM_BASE + 32'h400 : BANK1 - 32'h400;
  prog.build(cfg, start + 2 * rng_range(0, 7));
  add_loop_handler(cfg, handler_first, handler_last);
  prog.place(prog.base);
  use_core_defaults();
  loop_core_random(5, 3);
  u_core.train_percent = rng_range(70, 100);
  u_core.loop_interrupt_permille = 2;
  u_core.loop_handler = prog.bundles[handler_first].addr;
  u_core.loop_handler_end = prog.bundles[handler_last].addr;
  loop_bring_up(1'b0, !rng_chance(15));
  run_until_checked(5000);
  stop_core();
  loop_run_measures("loop_random");
  tb_measure("loop_random_loop_saves", $sformatf("%0d", u_core.loop_saves));
  tb_measure("loop_random_loop_returns", $sformatf("%0d", u_core.loop_returns));
  check_loop_predictions("loop_random");
  if (XIP_EN) loop_random_external_phase();
endtask

// the same in external code through the cache, encrypted where the build decrypts, with misses
// during captures and from-fetch loops
task automatic loop_random_external_phase();
  gen_cfg cfg;
  bit     encrypted;
  cfg = loop_random_cfg(1'b1);
  prog = new();
  prog.build(cfg, XIP_BASE + 32'h200 + 2 * rng_range(0, 7));
  encrypted = KEYSTREAM_EN;
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 32'hFFFF, 1'b1, 1'b0, encrypted, 1'b0, rng32());
  if (encrypted) xip_set_key(0, xip_random_key());
  xip_ext_images = {prog};
  use_core_defaults();
  loop_core_random(30, 2);
  u_xmem.latency_min = 2;
  u_xmem.latency_max = 30;
  xip_setup(prog, 32'd0);
  model.loops_enabled = 1'b1;
  u_core.prog = prog;
  u_core.redirect(prog.entry);

  // invalidates in the background keep misses coming while loops are captured and replayed
  xip_background_stop = 1'b0;
  fork
    xip_background_invalidates(20, 120, prog);
  join_none
  run_until_checked(u_core.checked + 3000);
  xip_background_stop = 1'b1;
  stop_core();
  repeat (50) @(posedge clk);
  loop_run_measures("loop_random_external");
  tb_measure("loop_random_external_reads", $sformatf("%0d", u_xmem.reads));
  check_loop_predictions("loop_random_external");
endtask

// random loop programs in static mode: every bundle on the timing model's cycle, with
// backpressure, interrupts, re-executes and completed redirects in capture and replay

task automatic loop_static_phase(input string label, input bit branches, input int ready_low,
                                 input int redirect_permille, input int bundles, input bit lbuf_en = 1'b1,
                                 input int save_permille = 0, input int resolve_min = 0);
  gen_cfg cfg;
  int     handler_first;
  int     handler_last;
  cfg = loop_random_cfg(branches);
  prog = new();
  prog.build(cfg, TCM_BASE + 32'h800 + 2 * rng_range(0, 7));
  if (save_permille != 0) begin
    add_loop_handler(cfg, handler_first, handler_last);
    prog.place(prog.base);
  end
  use_core_defaults();
  loop_core_random(ready_low, redirect_permille);
  if (redirect_permille == 0) u_core.spurious_wake_permille = 0;
  u_core.loop_interrupt_permille = save_permille;
  if (resolve_min != 0) begin
    u_core.resolve_min = resolve_min;
    u_core.resolve_max = 2 * resolve_min;
  end
  if (save_permille != 0) begin
    u_core.loop_handler = prog.bundles[handler_first].addr;
    u_core.loop_handler_end = prog.bundles[handler_last].addr;
  end
  loop_bring_up(1'b1, lbuf_en);
  run_until_checked(bundles);
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  loop_run_measures($sformatf("loop_static_%s", label));
  tb_measure($sformatf("loop_static_%s_loop_restarts", label), $sformatf("%0d", timing.loop_restarts));
  tb_measure($sformatf("loop_static_%s_replay_loop_backs", label), $sformatf("%0d", timing.replay_loop_backs));
  tb_measure($sformatf("loop_static_%s_fetch_loop_backs", label), $sformatf("%0d", timing.fetch_loop_backs));
  check_loop_predictions($sformatf("loop_static_%s", label));
endtask

task automatic test_loop_static();
  loop_static_phase("ready", 1'b0, 100, 0, 3000);
  loop_static_phase("branches", 1'b1, 100, 0, 3000);
  loop_static_phase("backpressure_redirects", 1'b0, 20, 4, 3000);
  loop_static_phase("branches_redirects", 1'b1, 20, 4, 3000);
  loop_static_phase("lbuf_off", 1'b1, 50, 2, 2000, 1'b0);
  loop_static_phase("interrupt_saves", 1'b1, 30, 3, 3000, 1'b1, 2);
  tb_measure("loop_static_interrupt_saves_returns", $sformatf("%0d", u_core.loop_returns));

  // slow resolves, so replay and fetch stop at 16 unresolved bundles
  loop_static_phase("inflight_limit", 1'b0, 100, 0, 2000, 1'b1, 0, 20);
  tb_measure("loop_static_inflight_limit_max_unresolved", $sformatf("%0d", u_core.max_pending));
  if (u_core.max_pending != INFLIGHT_LIMIT) tb_fail($sformatf("%0d bundles unresolved at most, not %0d", u_core.max_pending, INFLIGHT_LIMIT));
endtask

// loops from fetch with mispredicted branches inside and short bodies whose end is fetched
// before the setup is predecoded

task automatic test_loop_fetch_restore();
  gen_cfg cfg;
  for (int phase = 0; phase < 3; phase++) begin
    cfg = loop_random_cfg(1'b1);
    cfg.pct_loop_unbuffered = 100;
    cfg.pct_branch = 15;
    cfg.pct_backward = 40;
    cfg.loop_max_items = (phase == 0) ? 2 : 6;
    cfg.loop_max_count = 6;
    prog = new();
    prog.build(cfg, TCM_BASE + 32'hC00 + 2 * rng_range(0, 7));
    use_core_defaults();
    loop_core_random(30, (phase == 2) ? 3 : 0);
    loop_bring_up(phase != 1);
    run_until_checked(3000);
    stop_core();
    repeat (4) @(posedge clk);
    u_core.timing_check = 1'b0;
    loop_run_measures($sformatf("loop_fetch_restore_phase%0d", phase));
    check_loop_predictions($sformatf("loop_fetch_restore_phase%0d", phase));
  end
endtask

// a redirect while the exit bundle of a count-one innermost loop is presented

task automatic test_loop_redirect_exit();
  gen_cfg          cfg;
  loop_shape       shapes[$];
  loop_shape       inner;
  int unsigned     exit_addr;
  int              kind;
  int unsigned     count_before;
  longint unsigned presented_at;
  int              cases;
  cfg = default_cfg();
  for (int k = 0; k < 12; k++) begin
    inner = make_loop(1, rng_range(1, 4), k % 4 != 3);
    shapes.push_back(wrap_loop(6, inner, rng_range(0, 2), (k % 3 == 2) ? 0 : rng_range(1, 2), k % 4 != 3));
  end
  build_loop_program(cfg, shapes, TCM_BASE + 32'h1000 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  loop_bring_up(1'b0);
  cases = 0;
  foreach (shapes[k]) begin
    inner = innermost(shapes[k]);
    exit_addr = prog.bundles[inner.last_index].addr;
    kind = k % 3;

    // the first exit from fetch, later ones from replay; slow resolves keep bundles unresolved
    // for a redirect tied to one of them
    if (kind != 0) begin
      u_core.resolve_min = 40;
      u_core.resolve_max = 40;
    end
    wait_delivered_count(loop_first_addr(shapes[k]), 1);
    if (k >= 3) wait_delivered_count(exit_addr, 1 + k % 4);
    u_core.hold_addr <= exit_addr;
    u_core.hold_en <= 1'b1;
    while (u_core.present_log[u_core.present_log.size() - 1].addr != exit_addr) @(posedge clk);
    presented_at = u_core.present_log[u_core.present_log.size() - 1].cycle;
    repeat (rng_range(0, 3)) @(posedge clk);
    if (kind != 0 && u_core.pending.size() == 0) tb_fail($sformatf("loop %0d: nothing unresolved for a tied redirect", k));
    case (kind)
      0: begin
        // not tied to a bundle, nothing unresolved: resume at the exit bundle
        u_core.drain();
        u_core.redirect(exit_addr);
      end
      1: begin
        count_before = u_core.agains;
        u_core.again_permille = 1000;
        while (u_core.agains == count_before) @(posedge clk);
        u_core.again_permille = 0;
      end
      default: begin
        count_before = u_core.completed_redirects;
        u_core.completed_redirect_permille = 1000;
        while (u_core.completed_redirects == count_before) @(posedge clk);
        u_core.completed_redirect_permille = 0;
      end
    endcase
    if (u_core.redirect_log[u_core.redirect_log.size() - 1].cycle <= presented_at) begin
      tb_fail($sformatf("loop %0d: the redirect came before the exit bundle was presented", k));
    end
    u_core.hold_en <= 1'b0;
    u_core.resolve_min = 1;
    u_core.resolve_max = 3;
    cases++;
    wait_delivered_count(loop_fall_addr(shapes[k]), 1);
  end
  run_until_checked(u_core.checked + 50);
  stop_core();
  tb_measure("loop_redirect_exit_cases", $sformatf("%0d", cases));
  tb_measure("loop_redirect_exit_redirects", $sformatf("%0d", u_core.redirect_log.size()));
  check_loop_predictions("loop_redirect_exit");
endtask

// wait bundles at the end and in the middle of loops, from fetch and from replay

task automatic serve_waits(input string label, input int unsigned final_addr, output int unsigned best,
                           output int unsigned worst, output int served);
  int              from;
  int unsigned     addr;
  int unsigned     successor;
  longint unsigned delivered;
  int              first;
  int unsigned     latency;
  best = '1;
  worst = 0;
  served = 0;
  from = 0;
  forever begin
    if (from >= u_core.deliver_log.size()) begin
      @(posedge clk);
      continue;
    end
    addr = u_core.deliver_log[from].addr;
    delivered = u_core.deliver_log[from].cycle;
    from++;
    if (addr == final_addr) break;
    if (!prog.at.exists(addr) || prog.at[addr].wait_kind == WAIT_NONE) continue;

    // parked: nothing more may come until the wake
    successor = model.pc();
    repeat (rng_range(2, 12)) @(posedge clk);
    if (present_after(delivered) >= 0) begin
      tb_fail($sformatf("%s: 0x%08h presented while parked on 0x%08h", label,
                        u_core.present_log[present_after(delivered)].addr, addr));
    end
    u_core.pulse_wake();
    repeat (6) @(posedge clk);
    first = present_after(delivered);
    if (first < 0) tb_fail($sformatf("%s: nothing presented after the wake of 0x%08h", label, addr));
    if (u_core.present_log[first].addr != successor) begin
      tb_fail($sformatf("%s: 0x%08h presented after the wake of 0x%08h, expected 0x%08h", label,
                        u_core.present_log[first].addr, addr, successor));
    end
    latency = 32'(u_core.present_log[first].cycle - u_core.last_wake);
    if (latency < best) best = latency;
    if (latency > worst) worst = latency;
    served++;
  end
endtask

task automatic test_loop_wait();
  gen_cfg      cfg;
  loop_shape   shapes[$];
  loop_shape   shape;
  int unsigned best;
  int unsigned worst;
  int          served;
  int          failures;
  cfg = default_cfg();
  failures = 0;
  for (int phase = 0; phase < 2; phase++) begin
    shapes.delete();
    for (int k = 0; k < 8; k++) begin
      // buffered and from fetch, the wait bundle last or in the middle
      shape = make_loop(rng_range(2, 4), rng_range(2, 6), k % 2 == 0);
      shape.wait_item = (k % 4 < 2) ? shape.items.size() - 1 : rng_range(0, shape.items.size() - 2);
      shape.wait_kind = (k % 3 == 0) ? WAIT_SLEEP : WAIT_FRAME;
      if (k >= 6) shape = wrap_loop(2, shape, 1, (k == 6) ? 0 : 1, k % 2 == 0);
      shapes.push_back(shape);
    end
    build_loop_program(cfg, shapes, TCM_BASE + 32'h1400 + 2 * rng_range(0, 7));
    use_core_defaults();
    u_core.auto_wake = 1'b0;
    u_core.watchdog_limit = 2000;
    loop_bring_up(phase == 1);
    serve_waits($sformatf("phase %0d", phase), loop_fall_addr(shapes[shapes.size()-1]), best, worst, served);
    stop_core();
    repeat (4) @(posedge clk);
    u_core.timing_check = 1'b0;
    tb_measure($sformatf("loop_wait_%s_wakes", phase ? "static" : "dynamic"), $sformatf("%0d", served));
    tb_measure($sformatf("loop_wait_%s_wake_to_bundle_cycles", phase ? "static" : "dynamic"),
               (best == worst) ? $sformatf("%0d", best) : $sformatf("%0d..%0d", best, worst));
    if (best != 3 || worst != 3) failures++;
    check_loop_predictions($sformatf("loop_wait_phase%0d", phase));
  end
  if (failures != 0) tb_fail("wake to the next bundle not always 3 cycles");
endtask

// quiesce while the loop buffer keeps replaying

task automatic test_quiesce_replay();
  gen_cfg          cfg;
  loop_shape       shapes[$];
  bit              done;
  longint unsigned cycles;
  longint unsigned bundles;
  longint unsigned worst;
  int              failures;
  longint unsigned spans[$];
  int unsigned     accept_cycles[$];
  int unsigned     exit_cycles[$];
  cfg = default_cfg();
  shapes.push_back(make_loop(2000, rng_range(4, 20)));
  shapes.push_back(wrap_loop(300, make_loop(3, rng_range(2, 6)), 1, 1));
  build_loop_program(cfg, shapes, TCM_BASE + 32'h1800 + 2 * rng_range(0, 7));
  use_core_defaults();
  loop_bring_up(1'b0);
  foreach (shapes[k]) begin
    wait_delivered_count(loop_first_addr(shapes[k]), 3);
    repeat (rng_range(20, 60)) @(posedge clk);
    u_q.request(done);
    if (!done) tb_fail($sformatf("loop %0d: quiesce not accepted during replay", k));
    accept_cycles.push_back(u_q.last_cycles - 1);
    repeat (rng_range(20, 80)) @(posedge clk);
    u_q.exit(done);
    if (!done) tb_fail($sformatf("loop %0d: Q-Channel exit not acknowledged", k));
    exit_cycles.push_back(u_q.last_cycles - 1);
  end
  run_loop_cases("quiesce", shapes, 1'b0, worst, failures, spans);
  stop_core();
  tb_measure("quiesce_replay_qaccept_fall_cycles", $sformatf("%0d,%0d", accept_cycles[0], accept_cycles[1]));
  tb_measure("quiesce_replay_qaccept_rise_cycles", $sformatf("%0d,%0d", exit_cycles[0], exit_cycles[1]));
  tb_measure("quiesce_replay_extra_cycles_max", $sformatf("%0d", worst));
  foreach (accept_cycles[i]) begin
    if (accept_cycles[i] != 3 || exit_cycles[i] != 3) tb_fail("Q-Channel handshake not 3 cycles during replay");
  end
  if (failures != 0) tb_fail("replay lost cycles across the quiesce");
  check_loop_predictions("quiesce_replay");
  if (XIP_EN) quiesce_replay_miss_phase();
endtask

// Quiesce accepted during replay, the loop exits into external code while stopped: the miss
// waits with QACTIVE high until the exit, and the code then runs.
task automatic quiesce_replay_miss_phase();
  gen_cfg          cfg;
  loop_shape       shapes[$];
  code_image       external;
  code_image       loop_code;
  bundle_desc      b;
  bit              done;
  int              active_cycles;
  int unsigned     checked_before;
  cfg = default_cfg();
  external = new();
  external.build_straight(cfg, XIP_BASE + 32'h400 + 2 * rng_range(0, 7), 40);

  // TCM: a long buffered loop, then a jump into the external code
  shapes.push_back(make_loop(400, rng_range(4, 12)));
  build_loop_program(cfg, shapes, TCM_BASE + 32'h3800 + 2 * rng_range(0, 7));
  b = prog.bundles[prog.bundles.size() - 1];
  b.target_index = -1;
  b.target_addr = external.entry;
  prog.encode_all();
  loop_code = prog;
  foreach (external.bundles[i]) loop_code.at[external.bundles[i].addr] = external.bundles[i];

  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 32'h0FFF, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_tcm_images = {loop_code};
  xip_ext_images = {external};
  use_core_defaults();
  u_core.watchdog_limit = 4000;
  xip_setup(loop_code, 32'd0);
  model.loops_enabled = 1'b1;
  u_core.prog = loop_code;
  u_core.redirect(loop_code.entry);
  wait_delivered_count(loop_first_addr(shapes[0]), 3);
  u_q.request(done);
  if (!done) tb_fail("quiesce not accepted during replay");
  tb_measure("quiesce_replay_miss_qaccept_fall_cycles", $sformatf("%0d", u_q.last_cycles - 1));

  // the external entry is not delivered while stopped
  wait_delivered_count(loop_fall_addr(shapes[0]), 1);
  checked_before = u_core.checked;
  active_cycles = 0;
  repeat (60) begin
    @(posedge clk);
    if (qactive === 1'b1) active_cycles++;
  end
  foreach (u_core.deliver_log[i]) begin
    if (u_core.deliver_log[i].addr == external.entry) tb_fail("external code delivered while stopped");
  end
  tb_measure("quiesce_replay_miss_qactive_cycles", $sformatf("%0d", active_cycles));
  if (active_cycles < 40) tb_fail($sformatf("o_qactive high for %0d of 60 cycles while a miss waits", active_cycles));
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  wait_delivered_count(external.entry, 1);
  run_until_checked(u_core.checked + 20);
  stop_core();
  check_loop_predictions("quiesce_replay_miss");
endtask

// code patched by the loader while the core is parked, in the model as well

task automatic patch_bundle(input bundle_desc b);
  logic [7:0] bytes[int unsigned];
  prog.encode(b);
  for (int unsigned a = b.addr; a < b.addr + 2 * b.len(); a++) bytes[a] = prog.image[a];
  loader_write_bytes(b.addr, b.addr + 2 * b.len() - 1, bytes, 1'b1);
endtask

// parked on the handler's wait bundle with nothing unresolved
task automatic wait_parked(input int unsigned handler_addr);
  wait_delivered_count(handler_addr, 1);
  u_core.drain();
  repeat (4) @(posedge clk);
endtask

function automatic bundle_desc transfer_bundle(input gen_cfg cfg, input ctrl_kind_e kind, input bit hint = 1'b0);
  bundle_desc b;
  b = prog.new_bundle(cfg, 1'b1);
  b.ctrl = kind;
  b.hint = hint;
  return b;
endfunction

// a branch whose direction repeats every eight runs
function automatic bundle_desc pattern_branch(input gen_cfg cfg, input logic [7:0] pattern);
  bundle_desc b;
  b = transfer_bundle(cfg, CTRL_BRANCH);
  b.behaviour = BEH_PATTERN;
  b.pattern = pattern;
  b.pattern_len = 8;
  b.hint = $countones(pattern) > 4;
  return b;
endfunction

// taken transfers out of loops pop the levels they leave

task automatic test_loop_pop();
  gen_cfg     cfg;
  bundle_desc b;
  bundle_desc setup;
  bundle_desc outer;
  int         exits[$];
  int         calls[$];
  int         functions[3];
  int         callees[$];
  int         first;
  cfg = default_cfg();
  for (int phase = 0; phase < 2; phase++) begin
    prog = new();
    exits.delete();
    calls.delete();

    // main: each function called twice or more, and once more from inside a loop
    for (int i = 0; i < 3; i++) void'(prog.plain_bundle(cfg));
    callees = '{0, 0, 0, 1, 1, 2, 2};
    foreach (callees[i]) begin
      b = transfer_bundle(cfg, CTRL_CALL, 1'b1);
      b.target_index = -2 - callees[i];
      calls.push_back(b.index);
      void'(prog.plain_bundle(cfg));
    end
    outer = prog.loop_setup(cfg, 3, 1'b0);
    first = prog.bundles.size();
    b = transfer_bundle(cfg, CTRL_CALL, 1'b1);
    b.target_index = -2 - 2;
    calls.push_back(b.index);
    void'(prog.plain_bundle(cfg));
    outer.loop_body = prog.bundles.size() - first;
    void'(prog.plain_bundle(cfg));
    b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
    b.target_index = 0;
    prog.main_count = prog.bundles.size();

    // search loop left by a branch on its third run, so the second call runs all five
    functions[0] = prog.bundles.size();
    setup = prog.loop_setup(cfg, 5, 1'b0);
    first = prog.bundles.size();
    void'(prog.plain_bundle(cfg));
    b = pattern_branch(cfg, 8'b0000_0100);
    b.loop_pop = 2'd1;
    exits.push_back(b.index);
    void'(prog.plain_bundle(cfg));
    setup.loop_body = prog.bundles.size() - first;
    prog.bundles[exits[0]].target_index = prog.bundles.size();
    void'(prog.plain_bundle(cfg));
    void'(transfer_bundle(cfg, CTRL_RETURN));

    // a jump out, skipped by a branch except on the second run
    functions[1] = prog.bundles.size();
    setup = prog.loop_setup(cfg, 4, 1'b0);
    first = prog.bundles.size();
    void'(prog.plain_bundle(cfg));
    b = pattern_branch(cfg, 8'b1111_1101);
    b.target_index = prog.bundles.size() + 1;
    b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
    b.loop_pop = 2'd1;
    exits.push_back(b.index);
    void'(prog.plain_bundle(cfg));
    setup.loop_body = prog.bundles.size() - first;
    prog.bundles[exits[1]].target_index = prog.bundles.size();
    void'(prog.plain_bundle(cfg));
    void'(transfer_bundle(cfg, CTRL_RETURN));

    // a return out of two levels, skipped by a branch except on the third run
    functions[2] = prog.bundles.size();
    setup = prog.loop_setup(cfg, 3, 1'b0);
    first = prog.bundles.size();
    b = prog.loop_setup(cfg, 4, 1'b0);
    b.loop_body = 4;
    void'(prog.plain_bundle(cfg));
    b = pattern_branch(cfg, 8'b1111_1011);
    b.target_index = prog.bundles.size() + 1;
    b = transfer_bundle(cfg, CTRL_RETURN);
    b.loop_pop = 2'd2;
    void'(prog.plain_bundle(cfg));
    void'(prog.plain_bundle(cfg));
    setup.loop_body = prog.bundles.size() - first;
    void'(transfer_bundle(cfg, CTRL_RETURN));

    foreach (calls[i]) prog.bundles[calls[i]].target_index = functions[-2 - prog.bundles[calls[i]].target_index];
    prog.place(TCM_BASE + 32'h1C00 + 2 * rng_range(0, 7));

    use_core_defaults();
    u_core.resolve_max = 4;
    loop_bring_up(phase == 1);
    run_until_checked(1500);
    stop_core();
    repeat (4) @(posedge clk);
    u_core.timing_check = 1'b0;
    loop_run_measures($sformatf("loop_pop_%s", phase ? "static" : "dynamic"));
    check_loop_predictions($sformatf("loop_pop_%s", phase ? "static" : "dynamic"));
  end
endtask

// loop faults: the faulted bundle changes nothing, so after the code is mended the loops run their
// full counts from where they were

task automatic test_loop_fault();
  gen_cfg          cfg;
  bundle_desc      b;
  bundle_desc      faulty[$];
  int              mends[$];
  int              resume[$];
  loop_shape       shape;
  bundle_desc      setup;
  int              first;
  int              handler;
  int unsigned     faults_before;
  string           names[$];
  ctrl_kind_e      kinds[$];
  cfg = default_cfg();
  prog = new();
  for (int i = 0; i < 3; i++) void'(prog.plain_bundle(cfg));

  // a jump, a branch and a return as the last body bundle
  kinds = '{CTRL_JUMP, CTRL_BRANCH, CTRL_RETURN};
  foreach (kinds[k]) begin
    setup = prog.loop_setup(cfg, 3, 1'b1);
    first = prog.bundles.size();
    void'(prog.plain_bundle(cfg));
    b = transfer_bundle(cfg, kinds[k], k == 0);
    b.target_index = first;
    faulty.push_back(b);
    mends.push_back(0);
    resume.push_back(first);
    names.push_back($sformatf("%s at the loop end", b.ctrl.name()));
    setup.loop_body = 2;
    void'(prog.plain_bundle(cfg));
  end

  // a loop setup as the last body bundle of an outer loop
  setup = prog.loop_setup(cfg, 2, 1'b1);
  first = prog.bundles.size();
  void'(prog.plain_bundle(cfg));
  b = prog.loop_setup(cfg, 2, 1'b1);
  b.loop_body = 1;
  faulty.push_back(b);
  mends.push_back(0);
  resume.push_back(first);
  names.push_back("setup at the loop end");
  setup.loop_body = 2;
  void'(prog.plain_bundle(cfg));
  void'(prog.plain_bundle(cfg));

  // zero count and zero length
  for (int k = 0; k < 2; k++) begin
    b = prog.loop_setup(cfg, (k == 0) ? 0 : 3, 1'b1);
    b.loop_body = (k == 0) ? 2 : 0;
    b.loop_length = 10'd0;
    faulty.push_back(b);
    mends.push_back(1 + k);
    resume.push_back(b.index);
    names.push_back((k == 0) ? "zero count" : "zero length");
    void'(prog.plain_bundle(cfg));
    void'(prog.plain_bundle(cfg));
    void'(prog.plain_bundle(cfg));
  end

  // a fourth level
  shape = wrap_loop(2, wrap_loop(2, make_loop(2, 3), 1, 1), 1, 1);
  emit_loop(cfg, shape);
  b = prog.bundles[innermost(shape).first_index + 1];
  b.ctrl = CTRL_LOOP;
  b.loop_count = 16'd2;
  b.loop_length = 10'd2;
  b.cmask[b.slots-1] = 1'b0;
  faulty.push_back(b);
  mends.push_back(0);
  resume.push_back(b.index);
  names.push_back("fourth level");
  void'(prog.plain_bundle(cfg));

  // a jump at the end of a second and a third level, a setup at the end of a second level
  for (int depth = 2; depth <= 4; depth++) begin
    shape = (depth == 3) ? wrap_loop(2, wrap_loop(2, make_loop(2, 3), 1, 1), 1, 1) : wrap_loop(2, make_loop(3, 3), 1, 1);
    emit_loop(cfg, shape);
    b = prog.bundles[innermost(shape).last_index];
    b.ctrl = (depth == 4) ? CTRL_LOOP : CTRL_JUMP;
    b.hint = depth != 4;
    b.loop_count = 16'd2;
    b.loop_length = 10'd4;
    b.target_index = innermost(shape).first_index;
    b.cmask[b.slots-1] = 1'b0;
    faulty.push_back(b);
    mends.push_back(0);
    resume.push_back(innermost(shape).first_index);
    names.push_back((depth == 4) ? "setup at the end of a second level" : $sformatf("jump at the end of level %0d", depth));
    void'(prog.plain_bundle(cfg));
  end

  // loop_pop beyond the depth
  setup = prog.loop_setup(cfg, 2, 1'b0);
  first = prog.bundles.size();
  b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  b.loop_pop = 2'd2;
  b.target_index = first + 3;
  faulty.push_back(b);
  mends.push_back(3);
  resume.push_back(b.index);
  names.push_back("loop_pop beyond the depth");
  void'(prog.plain_bundle(cfg));
  setup.loop_body = 2;
  void'(prog.plain_bundle(cfg));
  void'(prog.plain_bundle(cfg));

  // the fault handler parks on a wait bundle
  handler = prog.bundles.size();
  b = prog.plain_bundle(cfg);
  b.wait_kind = WAIT_SLEEP;
  b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  b.target_index = handler;
  prog.main_count = prog.bundles.size();
  prog.place(TCM_BASE + 32'h2000 + 2 * rng_range(0, 7));

  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.watchdog_limit = 3000;
  loop_bring_up(1'b0, 1'b1, 1'b0);
  u_core.fault_target = prog.bundles[handler].addr;
  boot_at(prog.entry);
  foreach (faulty[k]) begin
    faults_before = u_core.faults;
    wait_parked(prog.bundles[handler].addr);
    if (u_core.faults != faults_before + 1 || u_core.fault_log[u_core.fault_log.size()-1].addr != faulty[k].addr) begin
      tb_fail($sformatf("%s: no loop fault on 0x%08h", names[k], faulty[k].addr));
    end

    // mend the bundle and go back
    b = faulty[k];
    case (mends[k])
      0: begin
        b.ctrl = CTRL_NONE;
        b.hint = 1'b0;
        b.loop_pop = 2'd0;
      end
      1: b.loop_count = 16'd2;
      2: b.loop_length = 10'(prog.bundles[b.index + 1].len());
      default: b.loop_pop = 2'd1;
    endcase
    patch_bundle(b);
    u_core.redirect(prog.bundles[resume[k]].addr);
  end
  wait_parked(prog.bundles[handler].addr);
  stop_core();
  tb_measure("loop_fault_faults", $sformatf("%0d", u_core.faults));
  tb_measure("loop_fault_bundles", $sformatf("%0d", u_core.checked));
  if (u_core.faults != faulty.size()) tb_fail($sformatf("%0d faults, expected %0d", u_core.faults, faulty.size()));
  check_loop_predictions("loop_fault");
endtask

// interrupt entry saves and clears the loop stack, the return loads it back

task automatic interrupt_round(input string label, input int unsigned hold_at, input int unsigned handler_addr,
                               input int unsigned park_addr);
  string diff;
  u_core.hold_addr <= hold_at;
  u_core.hold_en <= 1'b1;
  while (u_core.present_log[u_core.present_log.size() - 1].addr != hold_at) @(posedge clk);
  u_core.drain();
  u_core.loop_save_request = 1'b1;
  u_core.redirect(handler_addr);
  u_core.hold_en <= 1'b0;
  repeat (2) @(posedge clk);
  diff = loop_stack_diff(loop_stack, u_core.saved_loops);
  tb_measure($sformatf("loop_interrupt_%s_saved_levels", label), $sformatf("%0d", u_core.saved_loops.size()));
  if (diff != "") tb_fail($sformatf("%s: o_loop_stack after the save (seen/expected):%s", label, diff));

  // the handler parks, then returns with the saved stack
  wait_parked(park_addr);
  diff = loop_stack_diff(loop_stack, u_core.saved_loops);
  if (diff != "") tb_fail($sformatf("%s: o_loop_stack changed in the handler:%s", label, diff));
  u_core.loop_restore_value = loop_stack_to_port(u_core.saved_loops);
  u_core.loop_restore_request = 1'b1;
  u_core.redirect(hold_at);
endtask

task automatic test_loop_interrupt();
  gen_cfg     cfg;
  loop_shape  nest;
  loop_shape  routine;
  loop_shape  handler_loop;
  bundle_desc b;
  int         handler;
  int         handler_park;
  int         routine_call;
  int         second_handler;
  int         second_park;
  int         routine_start;
  cfg = default_cfg();
  for (int phase = 0; phase < 2; phase++) begin
    prog = new();
    for (int i = 0; i < 3; i++) void'(prog.plain_bundle(cfg));

    // three levels, interrupted in the innermost on a later run
    nest = wrap_loop(3, wrap_loop(3, make_loop(4, 3, phase == 0), 1, 1, phase == 0), 1, 1, phase == 0);
    emit_loop(cfg, nest);
    void'(prog.plain_bundle(cfg));

    // a routine with a loop, called here and by the second handler
    routine_call = prog.bundles.size();
    b = transfer_bundle(cfg, CTRL_CALL, 1'b1);
    void'(prog.plain_bundle(cfg));
    b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
    b.target_index = 0;
    prog.main_count = prog.bundles.size();
    routine_start = prog.bundles.size();
    routine = make_loop(6, 3, phase == 0);
    emit_loop(cfg, routine);
    void'(prog.plain_bundle(cfg));
    void'(transfer_bundle(cfg, CTRL_RETURN));
    prog.bundles[routine_call].target_index = routine_start;

    // first handler: a loop of its own, then park
    handler = prog.bundles.size();
    handler_loop = make_loop(3, 2, phase == 0);
    emit_loop(cfg, handler_loop);
    handler_park = prog.bundles.size();
    b = prog.plain_bundle(cfg);
    b.wait_kind = WAIT_FRAME;
    b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
    b.target_index = handler_park;

    // second handler: the same routine, then park
    second_handler = prog.bundles.size();
    b = transfer_bundle(cfg, CTRL_CALL, 1'b1);
    b.target_index = routine_start;
    second_park = prog.bundles.size();
    b = prog.plain_bundle(cfg);
    b.wait_kind = WAIT_FRAME;
    b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
    b.target_index = second_park;
    prog.place(TCM_BASE + 32'h2400 + 2 * rng_range(0, 7));

    use_core_defaults();
    u_core.auto_wake = 1'b0;
    u_core.watchdog_limit = 3000;
    loop_bring_up(1'b0);

    // at depth 0 on the nest's setup, at depth 2 while the nest is captured, at depth 3 in replay
    interrupt_round($sformatf("depth0_%s", phase ? "from_fetch" : "buffered"),
                    prog.bundles[nest.setup_index].addr,
                    prog.bundles[handler].addr, prog.bundles[handler_park].addr);
    interrupt_round($sformatf("depth2_%s", phase ? "from_fetch" : "buffered"),
                    prog.bundles[nest.items[1].first_index].addr,
                    prog.bundles[handler].addr, prog.bundles[handler_park].addr);
    wait_delivered_count(prog.bundles[innermost(nest).first_index].addr, 6);
    interrupt_round($sformatf("nest_%s", phase ? "from_fetch" : "buffered"),
                    prog.bundles[innermost(nest).first_index + 1].addr,
                    prog.bundles[handler].addr, prog.bundles[handler_park].addr);

    // interrupt the routine on its third run and run it again in the handler
    wait_delivered_count(prog.bundles[routine.first_index].addr, 3);
    interrupt_round($sformatf("routine_%s", phase ? "from_fetch" : "buffered"),
                    prog.bundles[routine.first_index + 2].addr,
                    prog.bundles[second_handler].addr, prog.bundles[second_park].addr);
    wait_delivered_count(prog.bundles[routine_call + 1].addr, 1);
    run_until_checked(u_core.checked + 100);
    stop_core();
    tb_measure($sformatf("loop_interrupt_phase%0d_bundles", phase), $sformatf("%0d", u_core.checked));
    check_loop_predictions($sformatf("loop_interrupt_phase%0d", phase));
  end
endtask

// dictionary write while parked in replay: the capture is dropped, the loop goes on with the new
// words, and the wake still takes three cycles

task automatic test_loop_dict_write();
  gen_cfg          cfg;
  loop_shape       shapes[$];
  loop_shape       shape;
  logic [7:0]      index;
  logic [31:0]     word;
  bit              done;
  int unsigned     wait_addr;
  int unsigned     successor;
  longint unsigned delivered;
  int              first;
  int unsigned     latency[$];
  int unsigned     new_words;
  int              from;
  int              start_index;
  cfg = default_cfg();
  cfg.decomp_en = 1'b1;
  if (!DECOMP_EN) tb_fail("loop_dict_write needs the decompressor");
  for (int phase = 0; phase < 2; phase++) begin
    shapes.delete();
    for (int k = 0; k < 3; k++) begin
      shape = make_loop(6, rng_range(3, 6));
      shape.wait_item = (k == 2) ? shape.items.size() - 1 : rng_range(0, shape.items.size() - 2);
      shapes.push_back(shape);
    end
    build_loop_program(cfg, shapes, TCM_BASE + 32'h2800 + 2 * rng_range(0, 7));

    // every body bundle starts with a compressed slot at one dictionary index
    index = 8'(rng32());
    foreach (shapes[k]) begin
      for (int i = shapes[k].first_index; i <= shapes[k].last_index; i++) begin
        if (prog.bundles[i].slots == 4 && prog.bundles[i].cmask == 4'd0) prog.bundles[i].slots = 3;
        prog.bundles[i].cmask[0] = 1'b1;
      end
    end
    prog.place(prog.base);
    foreach (shapes[k]) begin
      for (int i = shapes[k].first_index; i <= shapes[k].last_index; i++) begin
        prog.put_parcel(prog.bundles[i].addr + 2, {index, 8'(rng32())});
      end
    end

    use_core_defaults();
    u_core.auto_wake = 1'b0;
    u_core.watchdog_limit = 3000;
    loop_bring_up(phase == 1);
    foreach (shapes[k]) begin
      wait_addr = prog.bundles[shapes[k].first_index + shapes[k].wait_item].addr;
      start_index = u_core.deliver_log.size();

      // every run of the body parks once, and the write comes on the third run, in replay
      for (int n = 0; n < shapes[k].count; n++) begin
        wait_delivered(wait_addr);
        delivered = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
        successor = model.pc();
        repeat (4) @(posedge clk);
        if (n == 2) begin
          u_q.request(done);
          if (!done) tb_fail("Q-Channel request not accepted while parked");
          u_apb.read_expect(REG_STATUS, 32'h0000_0007, 1'b0, 32'h0000_0007);
          check_apb("held, stopped and parked in replay");
          // the dictionary word, a region, or both; once with the wake in the cycle of the write
          if (k != 1) begin
            word = prog.dict[index] ^ (rng32() | 32'h0000_0100);
            // The core takes a wake request at the next edge, so one set just after this edge
            // lands in the access phase of a write whose setup phase starts at the next falling edge.
            if (phase == 0 && k == 0) begin
              @(posedge clk);
              #1;
              u_core.wake_request = 1'b1;
            end
            u_apb.write_expect(REG_DICT + 12'(4 * index), word, 1'b0);
            model.write_dict(index, word);
            prog.dict[index] = word;
          end
          if (k != 0) write_region(1 + k, prog.base, prog.limit + 1024, 1'b1, 1'b0);
          timing.drop_capture();
          check_apb("configuration write in replay");
        end
        if (!(n == 2 && phase == 0 && k == 0)) begin
          if (present_after(delivered) >= 0) tb_fail("a bundle was presented while parked");
          u_core.pulse_wake();
        end
        repeat (6) @(posedge clk);
        first = present_after(delivered);
        if (first < 0 || u_core.present_log[first].addr != successor) begin
          tb_fail($sformatf("loop %0d: wrong or no bundle after the wake of 0x%08h", k, wait_addr));
        end
        if (n == 2) begin
          latency.push_back(32'(u_core.present_log[first].cycle - u_core.last_wake));
          from = u_core.deliver_log.size();
        end
      end
      wait_delivered_since(loop_fall_addr(shapes[k]), start_index);
      u_q.exit(done);
      if (!done) tb_fail("Q-Channel exit not acknowledged");
      for (int i = from; i < u_core.deliver_log.size(); i++) begin
        if (prog.at.exists(u_core.deliver_log[i].addr) && prog.at[u_core.deliver_log[i].addr].index >= shapes[k].first_index
            && prog.at[u_core.deliver_log[i].addr].index <= shapes[k].last_index) new_words++;
      end
    end
    u_core.auto_wake = 1'b1;
    run_until_checked(u_core.checked + 20);
    stop_core();
    repeat (4) @(posedge clk);
    u_core.timing_check = 1'b0;
    check_loop_predictions($sformatf("loop_dict_write_phase%0d", phase));
  end
  tb_measure("loop_dict_write_wake_cycles", $sformatf("%0d,%0d,%0d,%0d,%0d,%0d", latency[0], latency[1], latency[2],
                                                        latency[3], latency[4], latency[5]));
  tb_measure("loop_dict_write_body_bundles_after_writes", $sformatf("%0d", new_words));
  foreach (latency[i]) begin
    if (latency[i] != ((i == 0) ? 4 : 3)) tb_fail($sformatf("wake %0d after a write in replay: %0d cycles", i, latency[i]));
  end
endtask

// redirects into and out of buffered loops: a new capture starts at the next loop-back, and
// replay resumes from the iteration after it

// cycles of the n-th loop-back (from 1) after a cycle, or -1
function automatic int loop_back_gap(input int unsigned end_addr, input int unsigned start_addr,
                                     input longint unsigned after, input int n);
  for (int i = present_after(after); i >= 0 && i + 1 < u_core.present_log.size(); i++) begin
    if (u_core.present_log[i].addr == end_addr && u_core.present_log[i+1].addr == start_addr) begin
      n--;
      if (n == 0) return int'(u_core.present_log[i+1].cycle - u_core.present_log[i].cycle);
    end
  end
  return -1;
endfunction

task automatic test_loop_redirect();
  gen_cfg          cfg;
  loop_shape       shapes[$];
  bundle_desc      b;
  int              handler;
  int              park;
  int unsigned     hold_at;
  int unsigned     end_addr;
  int unsigned     start_addr;
  longint unsigned at;
  int              first_gap[$];
  int              second_gap[$];
  int              entry_latency[$];
  string           labels[$];
  cfg = default_cfg();
  prog = new();
  for (int i = 0; i < 3; i++) void'(prog.plain_bundle(cfg));
  for (int k = 0; k < 4; k++) begin
    shapes.push_back(make_loop(8, rng_range(3, 8)));
    emit_loop(cfg, shapes[k]);
    repeat ((k == 3) ? 12 : 1) void'(prog.plain_bundle(cfg));
  end
  b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  b.target_index = 0;
  prog.main_count = prog.bundles.size();
  handler = prog.bundles.size();
  for (int i = 0; i < 3; i++) void'(prog.plain_bundle(cfg));
  park = prog.bundles.size();
  b = prog.plain_bundle(cfg);
  b.wait_kind = WAIT_SLEEP;
  b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  b.target_index = park;
  prog.place(TCM_BASE + 32'h2C00 + 2 * rng_range(0, 7));

  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.watchdog_limit = 3000;
  loop_bring_up(1'b1);
  labels = '{"into_capture", "into_replay", "out_and_back", "again_in_replay"};
  foreach (shapes[k]) begin
    end_addr = prog.bundles[shapes[k].last_index].addr;
    start_addr = loop_first_addr(shapes[k]);
    hold_at = prog.bundles[shapes[k].first_index + 1].addr;
    if (k == 3) begin
      // slow resolves from the second run on, so the oldest unresolved bundle is in the loop
      wait_delivered_count(start_addr, 2);
      u_core.resolve_min = 30;
      u_core.resolve_max = 30;
      wait_delivered_count(start_addr, 1);
    end else begin
      wait_delivered_count(start_addr, (k == 0) ? 1 : 3);
    end
    u_core.hold_addr <= hold_at;
    u_core.hold_en <= 1'b1;
    while (u_core.present_log[u_core.present_log.size() - 1].addr != hold_at) @(posedge clk);
    case (k)
      0, 1: begin
        u_core.drain();
        u_core.redirect(hold_at);
      end
      2: begin
        u_core.drain();
        u_core.redirect(prog.bundles[handler].addr);
        u_core.hold_en <= 1'b0;
        wait_parked(prog.bundles[park].addr);
        u_core.redirect(hold_at);
      end
      default: begin
        // the oldest unresolved bundle runs again
        u_core.again_permille = 1000;
        while (u_core.agains == 0) @(posedge clk);
        u_core.again_permille = 0;
        u_core.resolve_min = 1;
        u_core.resolve_max = 3;
      end
    endcase
    at = u_core.last_redirect;
    u_core.hold_en <= 1'b0;
    wait_delivered_count(loop_fall_addr(shapes[k]), 1);
    entry_latency.push_back(int'(u_core.present_log[present_after(at)].cycle - at));
    first_gap.push_back(loop_back_gap(end_addr, start_addr, at, 1));
    second_gap.push_back(loop_back_gap(end_addr, start_addr, at, 2));
  end
  stop_core();
  repeat (4) @(posedge clk);
  u_core.timing_check = 1'b0;
  foreach (labels[k]) begin
    tb_measure($sformatf("loop_redirect_%s_first_bundle_cycles", labels[k]), $sformatf("%0d", entry_latency[k]));
    tb_measure($sformatf("loop_redirect_%s_next_loop_back_cycles", labels[k]), $sformatf("%0d", first_gap[k]));
    tb_measure($sformatf("loop_redirect_%s_loop_back_after_capture_cycles", labels[k]), $sformatf("%0d", second_gap[k]));
  end
  tb_measure("loop_redirect_loop_restarts", $sformatf("%0d", timing.loop_restarts));
  check_loop_predictions("loop_redirect");
endtask

// a fault on a loop-end bundle and its retry, and re-executes of loop-end bundles

task automatic test_loop_fault_retry();
  gen_cfg          cfg;
  loop_shape       shapes[$];
  bundle_desc      b;
  bundle_desc      bad;
  int              handler;
  int unsigned     end_addr;
  int unsigned     start_addr;
  int unsigned     count_before;
  int              presented;
  int              end_entry;
  cfg = default_cfg();
  prog = new();
  for (int i = 0; i < 3; i++) void'(prog.plain_bundle(cfg));
  for (int k = 0; k < 4; k++) begin
    shapes.push_back((k < 2) ? make_loop(5, rng_range(2, 6), k == 0)
                             : wrap_loop(3, make_loop(3, rng_range(2, 4), k == 2), 1, 0, k == 2));
    emit_loop(cfg, shapes[k]);
    void'(prog.plain_bundle(cfg));
  end
  b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  b.target_index = 0;
  prog.main_count = prog.bundles.size();
  handler = prog.bundles.size();
  b = prog.plain_bundle(cfg);
  b.wait_kind = WAIT_SLEEP;
  b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
  b.target_index = handler;

  // the end bundle of each loop holds a reserved control kind on its first fetch
  foreach (shapes[k]) begin
    bad = prog.bundles[innermost(shapes[k]).last_index];
    bad.raw_header_valid = 1'b1;
    bad.raw_header = make_header(bad.slots, bad.cmask, CTRL_RSVD, WAIT_NONE, 1'b0, 2'd0, bad.decode);
  end
  prog.place(TCM_BASE + 32'h3000 + 2 * rng_range(0, 7));

  use_core_defaults();
  u_core.auto_wake = 1'b0;
  u_core.watchdog_limit = 3000;
  loop_bring_up(1'b0, 1'b1, 1'b0);
  u_core.fault_target = prog.bundles[handler].addr;
  boot_at(prog.entry);
  foreach (shapes[k]) begin
    bad = prog.bundles[innermost(shapes[k]).last_index];
    end_addr = bad.addr;

    // fault, park in the handler, mend and retry the end bundle
    wait_parked(prog.bundles[handler].addr);
    if (u_core.fault_log.size() != k + 1 || u_core.fault_log[k].addr != end_addr) tb_fail($sformatf("loop %0d: no fault on its end bundle", k));
    bad.raw_header_valid = 1'b0;
    patch_bundle(bad);
    u_core.redirect(end_addr);

    // the end bundle again on a later pass, run again by the core while the loop start waits in D
    start_addr = loop_first_addr(innermost(shapes[k]));
    u_core.resolve_min = 30;
    u_core.resolve_max = 30;
    wait_delivered_count(start_addr, 2);
    u_core.hold_addr <= start_addr;
    u_core.hold_en <= 1'b1;
    presented = u_core.present_log.size();
    while (u_core.present_log.size() == presented
           || u_core.present_log[u_core.present_log.size() - 1].addr != start_addr) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    end_entry = -1;
    foreach (u_core.pending[i]) if (u_core.pending[i].addr == end_addr) end_entry = i;
    if (end_entry < 0) tb_fail($sformatf("loop %0d: the end bundle is not unresolved", k));
    for (int i = end_entry; i < u_core.pending.size(); i++) u_core.pending[i].resolve_at = u_core.cycle + 40 + i;
    while (u_core.pending.size() == 0 || u_core.pending[0].addr != end_addr) @(posedge clk);
    count_before = u_core.agains;
    u_core.again_permille = 1000;
    while (u_core.agains == count_before) @(posedge clk);
    u_core.again_permille = 0;
    u_core.hold_en <= 1'b0;
    u_core.resolve_min = 1;
    u_core.resolve_max = 3;
    wait_delivered_count(loop_fall_addr(shapes[k]), 1);
  end
  run_until_checked(u_core.checked + 40);
  stop_core();
  tb_measure("loop_fault_retry_faults", $sformatf("%0d", u_core.faults));
  tb_measure("loop_fault_retry_reexecutes", $sformatf("%0d", u_core.agains));
  check_loop_predictions("loop_fault_retry");
  if (XIP_EN) loop_bus_error_phase();
endtask

// Loops in external code whose end bundle takes a bus error on its first fetch. The core parks
// in the TCM, the error goes away, and a redirect retries the end bundle with the loop state it
// left.
task automatic loop_bus_error_phase();
  gen_cfg      cfg;
  loop_shape   shapes[$];
  bundle_desc  b;
  int unsigned end_addr;
  int unsigned error_beat;
  int unsigned faults_before;
  cfg = default_cfg();
  for (int k = 0; k < 3; k++) shapes.push_back(make_loop(rng_range(3, 6), rng_range(2, 8), k != 1));
  build_loop_program(cfg, shapes, XIP_BASE + 32'h200 + 2 * rng_range(0, 7));

  // end bundles of nine parcels, so the beat of their last parcel holds no earlier bundle
  foreach (shapes[k]) begin
    b = prog.bundles[shapes[k].last_index];
    b.slots = 4;
    b.cmask = 4'd0;
  end
  prog.place(prog.base);
  xip_clear_env();
  xip_set_region(0, XIP_BASE, XIP_BASE + 32'h3FFF, 1'b1, 1'b0, 1'b0, 1'b0, 32'd0);
  xip_ext_images = {prog};
  use_core_defaults();
  u_core.watchdog_limit = 3000;
  xip_setup(prog, 32'd0);
  model.loops_enabled = 1'b1;
  u_core.prog = prog;
  foreach (shapes[k]) begin
    end_addr = prog.bundles[shapes[k].last_index].addr;
    error_beat = (end_addr + 2 * prog.bundles[shapes[k].last_index].len() - 2) & ~32'h7;
    u_xmem.inject_error(error_beat, 2'b10);
    model.set_bus_error(error_beat, 1'b1);
  end
  u_core.redirect(prog.entry);
  foreach (shapes[k]) begin
    end_addr = prog.bundles[shapes[k].last_index].addr;
    error_beat = (end_addr + 2 * prog.bundles[shapes[k].last_index].len() - 2) & ~32'h7;
    faults_before = u_core.faults;
    while (u_core.faults == faults_before) @(posedge clk);
    if (u_core.fault_log[u_core.fault_log.size() - 1].addr != end_addr) begin
      tb_fail($sformatf("external loop %0d: bus error on 0x%08h, not on its end bundle", k,
                        u_core.fault_log[u_core.fault_log.size() - 1].addr));
    end
    repeat (20) @(posedge clk);
    u_xmem.inject_error(error_beat, 2'b00);
    model.set_bus_error(error_beat, 1'b0);
    u_core.drain();
    u_core.redirect(end_addr);
    wait_delivered_count(loop_fall_addr(shapes[k]), 1);
  end
  run_until_checked(u_core.checked + 20);
  stop_core();
  tb_measure("loop_fault_retry_bus_error_faults", $sformatf("%0d", u_core.faults));
  check_loop_predictions("loop_fault_retry_bus_error");
endtask

// reset in the middle of loops, with a saved loop stack on o_loop_stack: the next run must not
// see a level, a capture or the saved stack from before

task automatic test_loop_reset();
  gen_cfg cfg;
  int     saved_levels;
  saved_levels = 0;
  for (int round = 0; round < 4; round++) begin
    cfg = loop_random_cfg(round[0]);
    prog = new();
    prog.build(cfg, TCM_BASE + 32'h1000 + 2 * rng_range(0, 7));
    tb_measure($sformatf("loop_reset_round%0d_program_bundles", round), $sformatf("%0d", prog.bundles.size()));
    use_core_defaults();
    loop_core_random(50, 0);
    u_core.spurious_wake_permille = 0;
    loop_bring_up(round == 3);
    if (loop_stack !== '0) tb_fail($sformatf("round %0d: o_loop_stack 0x%060h after reset", round, loop_stack));
    run_until_checked(rng_range(200, 1500));

    // an interrupt entry leaves the stack on o_loop_stack, then the reset comes with the core busy
    u_core.loop_save_request = 1'b1;
    u_core.redirect(prog.entry);
    repeat (rng_range(2, 20)) @(posedge clk);
    saved_levels = saved_levels * 10 + u_core.saved_loops.size();
    if (loop_stack_diff(loop_stack, u_core.saved_loops) != "") tb_fail($sformatf("round %0d: o_loop_stack after the save", round));
    run_until_checked(u_core.checked + rng_range(20, 200));
    u_core.timing_check = 1'b0;
    check_loop_predictions($sformatf("loop_reset_round%0d", round));
  end
  stop_core();
  tb_measure("loop_reset_saved_levels_by_round", $sformatf("%04d", saved_levels));
endtask

// A wait bundle at the end of a buffered loop whose capture was dropped by a jump in the body takes
// a loop restart on its first delivery and parks on the loop start. The loop start then comes in
// cycle w+3 or d+4, whichever is later, for a wake w after the delivery d, in the cycle of the
// delivery, while the bundle waits for decode, or latched before its park began. In the first
// program the wait bundle is fetched. In the second it ends an inner buffered loop that shares the
// end, so it is replayed when it takes the restart, and a wake while it waits for decode releases
// the replay before its delivery.

task automatic test_loop_restart_wake();
  gen_cfg          cfg;
  bundle_desc      b;
  bundle_desc      setup;
  bundle_desc      inner;
  bundle_desc      w;
  bundle_desc      lead;
  int              first;
  int              inner_first;
  int              runs;
  int              from;
  int              next;
  int              kind;
  int              served;
  int unsigned     successor;
  longint unsigned presented;
  longint unsigned delivered;
  longint unsigned expected;
  cfg = default_cfg();
  served = 0;
  for (int phase = 0; phase < 2; phase++) begin
    // phase 0: three runs of [jump, lead, wait]; phase 1: two runs of [jump, two runs of [lead, wait]]
    prog = new();
    for (int i = 0; i < 3; i++) void'(prog.plain_bundle(cfg));
    setup = prog.loop_setup(cfg, phase ? 2 : 3, 1'b1);
    first = prog.bundles.size();
    b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
    b.target_index = first + 1;
    if (phase == 1) begin
      inner = prog.loop_setup(cfg, 2, 1'b1);
      inner_first = prog.bundles.size();
    end
    lead = prog.plain_bundle(cfg);
    w = prog.plain_bundle(cfg);
    w.wait_kind = WAIT_FRAME;
    if (phase == 1) inner.loop_body = prog.bundles.size() - inner_first;
    setup.loop_body = prog.bundles.size() - first;
    repeat (2) void'(prog.plain_bundle(cfg));
    b = transfer_bundle(cfg, CTRL_JUMP, 1'b1);
    b.target_index = 0;
    prog.main_count = prog.bundles.size();
    prog.place(TCM_BASE + 32'h3400 + 2 * rng_range(0, 7));

    use_core_defaults();
    u_core.auto_wake = 1'b0;
    u_core.watchdog_limit = 2000;
    u_core.hold_addr <= w.addr;
    u_core.hold_en <= 1'b1;
    loop_bring_up(1'b0);
    from = 0;
    runs = phase ? 4 : 3;
    for (int n = 0; n < 8 * runs; n++) begin
      // the restart comes at the first run of the outer loop, the second wait bundle in phase 1
      kind = (n % runs == phase) ? (n / runs) % 4 : 0;
      // A wake before the run is latched. In phase 1 the replay may take it before the wait bundle
      // is presented.
      if (kind == 3) u_core.pulse_wake();
      next = present_index(w.addr, from);
      while (next < 0) begin
        @(posedge clk);
        next = present_index(w.addr, from);
      end
      from = next + 1;
      presented = u_core.present_log[next].cycle;
      repeat (2) @(posedge clk);
      case (kind)
        1: begin
          // wake while the bundle waits for decode
          u_core.pulse_wake();
          repeat (2) @(posedge clk);
          u_core.hold_en <= 1'b0;
        end
        2: begin
          // wake in the cycle of the delivery
          u_core.hold_en <= 1'b0;
          u_core.wake_request = 1'b1;
        end
        default: u_core.hold_en <= 1'b0;
      endcase
      wait_delivered(w.addr);
      delivered = u_core.deliver_log[u_core.deliver_log.size() - 1].cycle;
      successor = model.pc();
      u_core.hold_en <= 1'b1;
      if (kind == 0) begin
        repeat (rng_range(1, 4)) @(posedge clk);
        if (present_after(delivered) >= 0) tb_fail("a bundle was presented while parked");
        u_core.pulse_wake();
      end
      repeat (8) @(posedge clk);
      if ((kind == 1 && !(u_core.last_wake > presented && u_core.last_wake < delivered)) ||
          (kind == 2 && u_core.last_wake != delivered) ||
          (kind == 3 && (u_core.last_wake >= delivered || (phase == 0 && u_core.last_wake >= presented)))) begin
        tb_fail($sformatf("phase %0d run %0d: wake in cycle %0d misplaced (presented %0d, delivered %0d)",
                          phase, n, u_core.last_wake, presented, delivered));
      end
      expected = (u_core.last_wake <= delivered) ? delivered + 4 : u_core.last_wake + 3;
      next = present_after(delivered);
      if (next < 0) begin
        tb_fail($sformatf("phase %0d run %0d: nothing presented after the wait bundle delivered in cycle %0d, wake in cycle %0d",
                          phase, n, delivered, u_core.last_wake));
      end else if (u_core.present_log[next].addr != successor || u_core.present_log[next].cycle != expected) begin
        tb_fail($sformatf("phase %0d run %0d: 0x%08h in cycle %0d after the wait bundle (delivered %0d, wake %0d), expected 0x%08h in cycle %0d",
                          phase, n, u_core.present_log[next].addr, u_core.present_log[next].cycle,
                          delivered, u_core.last_wake, successor, expected));
      end
      served++;
    end
    u_core.hold_en <= 1'b0;
    u_core.auto_wake = 1'b1;
    run_until_checked(u_core.checked + 20);
    stop_core();
    repeat (4) @(posedge clk);
  end
  tb_measure("loop_restart_wake_runs", $sformatf("%0d", served));
endtask

// dispatch
task automatic run_loop_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "loop_zero_overhead": fork test_loop_zero_overhead(); join
    "loop_from_fetch":    fork test_loop_from_fetch(); join
    "loop_shared_end":    fork test_loop_shared_end(); join
    "loop_random":        fork test_loop_random(); join
    "loop_static":        fork test_loop_static(); join
    "loop_fetch_restore": fork test_loop_fetch_restore(); join
    "loop_redirect_exit": fork test_loop_redirect_exit(); join
    "loop_wait":          fork test_loop_wait(); join
    "quiesce_replay":     fork test_quiesce_replay(); join
    "loop_pop":           fork test_loop_pop(); join
    "loop_fault":         fork test_loop_fault(); join
    "loop_interrupt":     fork test_loop_interrupt(); join
    "loop_dict_write":    fork test_loop_dict_write(); join
    "loop_redirect":      fork test_loop_redirect(); join
    "loop_fault_retry":   fork test_loop_fault_retry(); join
    "loop_reset":         fork test_loop_reset(); join
    "loop_restart_wake":  fork test_loop_restart_wake(); join
    default: found = 1'b0;
  endcase
endtask
