// Dictionary swap tests

// Every transfer below starts right after a rising clock edge, where cycle_now holds the cycle
// that ended there. The slave answers in the access phase, so a transfer started there has its
// setup phase in cycle_now + 1 and its access phase in cycle_now + 2.

longint unsigned dict_access_cycle;
int unsigned     dict_refused[string];
int unsigned     dict_gaps[int];  // cycles from the arming write to the redirect that exchanged
int unsigned     dict_d_states[string];
bit [1:0]        dict_redirect_d[longint unsigned];
bit              dict_traffic_run;
int unsigned     dict_traffic_accesses;
int unsigned     dict_traffic_arms;
int unsigned     dict_traffic_exchanges;
int unsigned     dict_traffic_refused;
gsi_model        dict_traffic_model;
int unsigned     dict_traffic_seen;
int unsigned     dict_traffic_arms_seen;

// the D register at each redirect: valid, and held by decode
always @(posedge clk) begin
  if (rst_n && exe_redirect === 1'b1) dict_redirect_d[cycle_now] = {bundle_valid === 1'b1, bundle_ready !== 1'b1};
end

function automatic bit dict_is_alt(input logic [11:0] addr);
  return addr >= REG_DICT_ALT && addr < REG_DICT_ALT + 12'h400;
endfunction

function automatic bit dict_is_main(input logic [11:0] addr);
  return addr >= REG_DICT && addr < REG_DICT_ALT;
endfunction

function automatic int unsigned dict_index(input logic [11:0] addr);
  return (addr >> 2) & 8'hFF;
endfunction

function automatic string dict_kind(input logic [11:0] addr);
  if (dict_is_alt(addr)) return "dict_alt";
  if (dict_is_main(addr)) return "dict";
  if (addr == REG_DICT_CTRL) return "swap";
  return "status";
endfunction

// access phases

task automatic dict_wait_issue(input longint unsigned access);
  while (cycle_now + 2 < access) @(posedge clk);
  if (cycle_now + 2 != access) begin
    tb_fail($sformatf("a transfer for access cycle %0d is issued too late (cycle %0d)", access, cycle_now));
  end
endtask

// A write checked against the model in its access cycle. stopped_held is the state that DICT
// writes need, which the test knows.
task automatic dict_write(input logic [11:0] addr, input logic [31:0] data, input bit stopped_held = 1'b0,
                          input logic [3:0] strobes = 4'hF);
  logic [31:0] unused;
  bit          slverr;
  bit          timed_out;
  bit          expected;
  bit          pending;
  u_apb.transfer(1'b1, addr, data, strobes, unused, slverr, timed_out);
  dict_access_cycle = cycle_now;
  pending = model.swap_pending(dict_access_cycle);
  if (addr == REG_DICT_CTRL) expected = model.dict_ctrl_write(data, strobes, dict_access_cycle);
  else if (dict_is_alt(addr)) expected = model.dict_alt_write(dict_index(addr), data, strobes, dict_access_cycle);
  else if (dict_is_main(addr)) begin
    expected = model.dict_write(dict_index(addr), data, strobes, stopped_held, dict_access_cycle);
  end else expected = 1'b1;
  if (timed_out || slverr !== expected) begin
    tb_fail($sformatf("write 0x%08h strobes %b to 0x%03h in cycle %0d: PSLVERR %b, the model gives %b%s%s",
                      data, strobes, addr, dict_access_cycle, slverr, expected,
                      pending ? " (swap pending)" : "", timed_out ? " (no PREADY)" : ""));
  end
  if (slverr && pending && strobes == 4'hF && addr != REG_DICT_STATUS) begin
    dict_refused[dict_kind(addr)] = dict_refused.exists(dict_kind(addr)) ? dict_refused[dict_kind(addr)] + 1 : 1;
  end
endtask

task automatic dict_read(input logic [11:0] addr, output logic [31:0] data);
  bit          slverr;
  bit          timed_out;
  logic [31:0] expected;
  u_apb.transfer(1'b0, addr, 32'd0, 4'h0, data, slverr, timed_out);
  dict_access_cycle = cycle_now;
  if (addr == REG_DICT_STATUS) expected = model.dict_status_read(dict_access_cycle);
  else if (dict_is_alt(addr)) expected = model.dict_word_at(dict_index(addr), 1'b1, dict_access_cycle - 1);
  else if (dict_is_main(addr)) expected = model.dict_word_at(dict_index(addr), 1'b0, dict_access_cycle - 1);
  else expected = 32'd0;
  if (timed_out || slverr !== 1'b0 || data !== expected) begin
    tb_fail($sformatf("read of 0x%03h in cycle %0d: 0x%08h PSLVERR %b, the model gives 0x%08h%s", addr,
                      dict_access_cycle, data, slverr, expected, timed_out ? " (no PREADY)" : ""));
  end
endtask

task automatic dict_read_check(input logic [11:0] addr);
  logic [31:0] unused;
  dict_read(addr, unused);
endtask

// firmware sequence

task automatic dict_write_alt_words(input int count);
  for (int n = 0; n < count; n++) dict_write(REG_DICT_ALT + 12'(4 * rng_range(0, 255)), rng32());
endtask

task automatic dict_poll_pending(input int limit = 20);
  logic [31:0] status;
  for (int n = 0; n < limit; n++) begin
    dict_read(REG_DICT_STATUS, status);
    if (status[0]) return;
  end
  tb_fail($sformatf("DICT_STATUS.PENDING not set after %0d reads", limit));
endtask

// Arms a swap with an interrupt redirect in the arming cycle plus gap, which can be negative, so
// the redirect comes first. The core must be active. Returns the two cycles.
task automatic dict_arm_with_redirect(input int gap, output longint unsigned armed, output longint unsigned redirect);
  longint unsigned first;
  first = cycle_now + 2;
  armed = (gap < 0) ? first - longint'(gap) : first;
  redirect = (gap < 0) ? first : first + longint'(gap);
  u_core.add_resume(redirect);
  dict_wait_issue(armed);
  dict_write(REG_DICT_CTRL, 32'd1);
  if (dict_access_cycle != armed) tb_fail($sformatf("arming write in cycle %0d, planned %0d", dict_access_cycle, armed));
endtask

// After a swap was armed in cycle armed: waits for its exchange and counts the order of the
// redirect that made it
task automatic dict_wait_exchange(input longint unsigned armed, input int limit = 4000);
  longint unsigned t;
  int              gap;
  int              waited;
  if (!DECOMP_EN) return;
  waited = 0;
  while (model.swap_is_armed()) begin
    @(posedge clk);
    if (++waited > limit) tb_fail($sformatf("swap armed in cycle %0d not exchanged in %0d cycles", armed, limit));
  end
  repeat (3) @(posedge clk);
  t = model.swap_redirect_in();
  gap = int'(t) - int'(armed);
  if (dict_redirect_d.exists(t)) begin
    string state;
    state = !dict_redirect_d[t][1] ? "d_empty" : dict_redirect_d[t][0] ? "d_stalled" : "d_ready";
    dict_d_states[state] = dict_d_states.exists(state) ? dict_d_states[state] + 1 : 1;
  end
  dict_gaps[gap] = dict_gaps.exists(gap) ? dict_gaps[gap] + 1 : 1;
endtask

// A swap armed by a test write of its own gets a redirect of its own
task automatic dict_settle();
  if (!model.swap_is_armed()) return;
  u_core.add_resume(cycle_now + 2);
  dict_wait_exchange(model.swap_armed_in());
endtask

task automatic dict_sample_reads(input int count);
  for (int n = 0; n < count; n++) begin
    dict_read_check(REG_DICT + 12'(4 * rng_range(0, 255)));
    dict_read_check(REG_DICT_ALT + 12'(4 * rng_range(0, 255)));
  end
endtask

task automatic dict_read_all();
  for (int i = 0; i < int'(DICT_ENTRIES); i++) begin
    dict_read_check(REG_DICT + 12'(4 * i));
    dict_read_check(REG_DICT_ALT + 12'(4 * i));
  end
endtask

function automatic void dict_report(input string label);
  string gaps;
  gaps = "";
  foreach (dict_gaps[g]) gaps = {gaps, $sformatf(" %0d:%0d", g, dict_gaps[g])};
  tb_measure($sformatf("%s_swaps_armed", label), $sformatf("%0d", model.swap_arms));
  tb_measure($sformatf("%s_exchanges", label), $sformatf("%0d", model.swap_exchanges));
  tb_measure($sformatf("%s_exchange_gaps", label), (gaps == "") ? "none" : gaps.substr(1, gaps.len() - 1));
  foreach (dict_refused[k]) tb_measure($sformatf("%s_refused_%s", label, k), $sformatf("%0d", dict_refused[k]));
  foreach (dict_d_states[k]) tb_measure($sformatf("%s_exchanging_redirects_%s", label, k), $sformatf("%0d", dict_d_states[k]));
endfunction

function automatic void dict_clear_counts();
  dict_refused.delete();
  dict_gaps.delete();
  dict_d_states.delete();
endfunction

// Background traffic for the measuring tests: DICT_ALT writes, swaps and status reads while the
// core runs. A swap waits for whatever redirect the test gives, and writes get errors meanwhile.
// The counts add up over the models of every bring-up.
function automatic void dict_traffic_count();
  if (model != dict_traffic_model) begin
    dict_traffic_model = model;
    dict_traffic_seen = 0;
    dict_traffic_arms_seen = 0;
  end
  if (model != null && model.swap_exchanges > dict_traffic_seen) begin
    dict_traffic_exchanges += model.swap_exchanges - dict_traffic_seen;
    dict_traffic_seen = model.swap_exchanges;
  end
  if (model != null && model.swap_arms > dict_traffic_arms_seen) begin
    dict_traffic_arms += model.swap_arms - dict_traffic_arms_seen;
    dict_traffic_arms_seen = model.swap_arms;
  end
endfunction

task automatic dict_traffic();
  int choice;
  forever begin
    @(posedge clk);
    dict_traffic_count();
    if (!dict_traffic_run) break;
    if (!u_core.active || model == null) continue;
    dict_traffic_busy = 1'b1;
    choice = rng_range(0, 99);
    if (choice < 70) dict_write(REG_DICT_ALT + 12'(4 * rng_range(0, 255)), rng32());
    else if (choice < 85) dict_write(REG_DICT_CTRL, 32'd1);
    else if (choice < 92) dict_read_check(REG_DICT_STATUS);
    else dict_read_check(REG_DICT_ALT + 12'(4 * rng_range(0, 255)));
    if (choice < 85 && model.swap_pending(dict_access_cycle)) dict_traffic_refused++;
    dict_traffic_accesses++;
    dict_traffic_busy = 1'b0;
  end
endtask

function automatic void dict_traffic_report(input string label);
  tb_measure($sformatf("%s_dictionary_accesses", label), $sformatf("%0d", dict_traffic_accesses));
  tb_measure($sformatf("%s_swaps_armed", label), $sformatf("%0d", dict_traffic_arms));
  tb_measure($sformatf("%s_exchanges", label), $sformatf("%0d", dict_traffic_exchanges));
  tb_measure($sformatf("%s_writes_refused_pending", label), $sformatf("%0d", dict_traffic_refused));
endfunction

task automatic dict_traffic_start();
  dict_alt_fill = 1'b1;
  dict_traffic_run = 1'b1;
  dict_traffic_accesses = 0;
  dict_traffic_arms = 0;
  dict_traffic_exchanges = 0;
  dict_traffic_refused = 0;
  dict_traffic_model = null;
  fork
    dict_traffic();
  join_none
endtask

task automatic dict_traffic_stop();
  dict_traffic_run = 1'b0;
  while (dict_traffic_busy) @(posedge clk);
  @(posedge clk);
endtask

function automatic gen_cfg dict_cfg();
  gen_cfg cfg;
  cfg = default_cfg();
  cfg.pct_compress = 60;
  return cfg;
endfunction

// random programs and swaps

task automatic test_dict_swap_random();
  gen_cfg          cfg;
  longint unsigned armed;
  longint unsigned redirect;
  int              swaps;
  int              firmware;
  cfg = dict_cfg();
  cfg.main_bundles = rng_range(150, 350);
  cfg.functions = rng_range(1, 8);
  cfg.pct_wait = 2;
  cfg.pct_illegal = rng_chance(50) ? 1 : 0;
  prog = new();
  prog.build(cfg, (rng_chance(50) ? TCM_BASE : BANK1) + 32'h400 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.ready_percent = rng_chance(30) ? rng_range(20, 50) : rng_range(60, 100);
  u_core.resolve_max = rng_range(2, 12);
  u_core.interrupt_permille = 2;
  u_core.again_permille = 3;
  u_core.completed_redirect_permille = 3;
  u_core.wake_max = 20;
  u_core.fault_resume_next = 1'b1;
  u_core.interrupt_anywhere_percent = 30;
  dict_alt_fill = 1'b1;
  dict_clear_counts();
  bring_up(prog);
  run_until_checked(50);

  // the redirect in every cycle from the arming write on, then the firmware sequence
  swaps = 80;
  firmware = 0;
  for (int k = 0; k < swaps; k++) begin
    repeat (rng_range(1, 150)) @(posedge clk);
    dict_write_alt_words(rng_range(0, 6));
    if (k % 10 == 9) begin
      dict_write(REG_DICT_CTRL, 32'd1);
      armed = dict_access_cycle;
      dict_poll_pending();
      u_core.add_resume(cycle_now + 2);
      firmware++;
    end else begin
      dict_arm_with_redirect(k % 10, armed, redirect);
    end
    dict_wait_exchange(armed);
    dict_sample_reads(2);
  end
  run_until_checked(u_core.checked + 200);
  stop_core();
  dict_read_all();
  dict_report("dict_swap_random");
  tb_measure("dict_swap_random_firmware_swaps", $sformatf("%0d", firmware));
  tb_measure("dict_swap_random_bundles", $sformatf("%0d", u_core.checked));
  tb_measure("dict_swap_random_mispredicts", $sformatf("%0d", u_core.mispredicts));
  tb_measure("dict_swap_random_wrong_path_bundles", $sformatf("%0d", u_core.wrong_path_bundles));
  if (model.swap_exchanges != swaps) tb_fail($sformatf("%0d exchanges for %0d swaps", model.swap_exchanges, swaps));
endtask

// DR-20: the arming write against redirects in every cycle around it

task automatic test_dict_swap_order();
  gen_cfg          cfg;
  longint unsigned armed;
  longint unsigned redirect;
  int              gap;
  int              ahead;
  int              same;
  int              after;
  int              late;
  cfg = dict_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h600 + 2 * rng_range(0, 7), 300);
  use_core_defaults();
  u_core.ready_percent = rng_range(70, 100);
  dict_alt_fill = 1'b1;
  dict_clear_counts();
  bring_up(prog);
  run_until_checked(60);
  ahead = 0;
  same = 0;
  after = 0;
  late = 0;
  for (int round = 0; round < 4; round++) begin
    for (gap = -5; gap <= 5; gap++) begin
      repeat (rng_range(2, 20)) @(posedge clk);
      dict_write_alt_words(rng_range(0, 3));
      dict_arm_with_redirect(gap, armed, redirect);
      if (redirect < armed) begin
        // this redirect swaps nothing, and the old words stay until the next one
        ahead++;
        repeat (rng_range(8, 20)) @(posedge clk);
        if (!model.swap_is_armed()) tb_fail($sformatf("the model swapped at the redirect of cycle %0d before the write of %0d",
                                                      redirect, armed));
        u_core.add_resume(cycle_now + 2);
        late++;
      end else if (redirect == armed) begin
        same++;
      end else begin
        after++;
      end
      dict_wait_exchange(armed);
      if (redirect >= armed && model.swap_redirect_in() != redirect) begin
        tb_fail($sformatf("swap armed in cycle %0d exchanged at the redirect of cycle %0d, planned %0d", armed,
                          model.swap_redirect_in(), redirect));
      end
      run_until_checked(u_core.checked + rng_range(10, 30));
    end
  end
  stop_core();
  dict_read_all();
  dict_report("dict_swap_order");
  tb_measure("dict_swap_order_redirect_before_write", $sformatf("%0d", ahead));
  tb_measure("dict_swap_order_redirect_in_write_cycle", $sformatf("%0d", same));
  tb_measure("dict_swap_order_redirect_after_write", $sformatf("%0d", after));
  tb_measure("dict_swap_order_bundles", $sformatf("%0d", u_core.checked));
endtask

// DICT_ALT written through every kind of delivery, with no effect before the swap

// Back-to-back writes, with a cycle left out now and then so the access phases fall in both
// parities of cycle, until the cycle limit or the stop flag
bit dict_live_stop;

task automatic dict_alt_burst(input longint unsigned stop_at, output int writes);
  writes = 0;
  while (cycle_now < stop_at && !dict_live_stop) begin
    if (rng_chance(25)) @(posedge clk);
    dict_write(REG_DICT_ALT + 12'(4 * rng_range(0, 255)), rng32());
    writes++;
  end
endtask

task automatic dict_live_swap(input string label);
  longint unsigned armed;
  longint unsigned redirect;
  dict_sample_reads(4);
  dict_arm_with_redirect(rng_range(0, 4), armed, redirect);
  dict_wait_exchange(armed);
  run_until_checked(u_core.checked + 100);
  tb_measure($sformatf("dict_alt_live_%s_exchanges", label), $sformatf("%0d", model.swap_exchanges));
endtask

task automatic test_dict_alt_live();
  gen_cfg    cfg;
  loop_shape shapes[$];
  int        writes;
  bit        done;
  int        wait_index;
  int        parked_at;

  // ordinary fetch
  cfg = dict_cfg();
  cfg.main_bundles = 200;
  prog = new();
  prog.build(cfg, TCM_BASE + 32'h400 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.ready_percent = rng_range(60, 100);
  dict_alt_fill = 1'b1;
  dict_clear_counts();
  bring_up(prog);
  dict_alt_burst(cycle_now + 600, writes);
  tb_measure("dict_alt_live_fetch_writes", $sformatf("%0d", writes));
  dict_live_swap("fetch");
  stop_core();

  // loop capture and replay: a buffered loop that replays for long, and a nest
  cfg = dict_cfg();
  shapes.delete();
  shapes.push_back(make_loop(rng_range(30, 60), rng_range(20, 40)));
  shapes.push_back(random_nest(3, 1'b1));
  shapes.push_back(make_loop(rng_range(20, 40), 64));
  build_loop_program(cfg, shapes, TCM_BASE + 32'h800 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  loop_bring_up(1'b0);
  dict_live_stop = 1'b0;
  fork
    begin
      wait_delivered_count(loop_fall_addr(shapes[shapes.size()-1]), 1);
      dict_live_stop = 1'b1;
    end
    dict_alt_burst(cycle_now + 200000, writes);
  join
  dict_live_stop = 1'b0;
  tb_measure("dict_alt_live_loop_writes", $sformatf("%0d", writes));
  dict_live_swap("loop");
  stop_core();

  // parked on a wait bundle, then stopped on the Q-Channel while fetching from the TCM
  cfg = dict_cfg();
  cfg.main_bundles = 120;
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h300 + 2 * rng_range(0, 7), 120);
  wait_index = rng_range(30, 60);
  prog.bundles[wait_index].wait_kind = WAIT_FRAME;
  prog.encode_all();
  use_core_defaults();
  u_core.auto_wake = 1'b0;
  bring_up(prog);
  reg_wait_parked(2000);
  u_core.drain();
  parked_at = u_core.checked;
  dict_alt_burst(cycle_now + 300, writes);
  tb_measure("dict_alt_live_parked_writes", $sformatf("%0d", writes));
  if (u_core.checked != parked_at || u_core.deliver_log[u_core.deliver_log.size() - 1].addr != prog.bundles[wait_index].addr) begin
    tb_fail($sformatf("bundles delivered while parked on 0x%08h", prog.bundles[wait_index].addr));
  end
  u_core.pulse_wake();
  u_core.auto_wake = 1'b1;
  run_until_checked(u_core.checked + 100);
  u_q.request(done);
  if (!done) tb_fail("Q-Channel request not accepted");
  dict_alt_burst(cycle_now + 400, writes);
  tb_measure("dict_alt_live_stopped_writes", $sformatf("%0d", writes));
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  dict_live_swap("stopped");
  stop_core();
  dict_read_all();
  dict_report("dict_alt_live");
endtask

// swaps at redirects inside loops

// Counts the swap when the planned redirect made it, which a mispredict before it can prevent
task automatic dict_loop_swap(input loop_shape shape, input bit again, inout int swaps);
  longint unsigned armed;
  longint unsigned redirect;
  int unsigned     agains;
  wait_delivered_count(loop_first_addr(shape), rng_range(2, 4));
  repeat (rng_range(0, 10)) @(posedge clk);
  dict_write_alt_words(rng_range(0, 2));
  if (again) begin
    agains = u_core.agains;
    dict_write(REG_DICT_CTRL, 32'd1);
    armed = dict_access_cycle;
    u_core.again_permille = 1000;
    while (u_core.agains == agains) @(posedge clk);
    u_core.again_permille = 0;
    redirect = u_core.last_redirect;
  end else begin
    dict_arm_with_redirect(rng_range(0, 3), armed, redirect);
  end
  dict_wait_exchange(armed);
  if (model.swap_redirect_in() == redirect) swaps++;
endtask

task automatic test_dict_swap_loops();
  gen_cfg    cfg;
  loop_shape shapes[$];
  int        swaps;
  int        agains;
  cfg = dict_cfg();
  shapes.push_back(make_loop(120, rng_range(8, 30)));
  shapes.push_back(make_loop(100, rng_range(4, 12), 1'b0));
  shapes.push_back(make_loop(20, 70));
  shapes.push_back(wrap_loop(10, make_loop(6, rng_range(2, 6)), 2, 1));
  build_loop_program(cfg, shapes, TCM_BASE + 32'h600 + 2 * rng_range(0, 7));
  use_core_defaults();
  u_core.watchdog_limit = 2000;
  u_core.ready_percent = rng_range(70, 100);
  dict_alt_fill = 1'b1;
  dict_clear_counts();
  loop_bring_up(1'b0);
  swaps = 0;
  agains = 0;
  for (int round = 0; round < 3; round++) begin
    foreach (shapes[k]) begin
      dict_loop_swap(shapes[k], 1'b0, swaps);
      dict_loop_swap(shapes[k], 1'b1, agains);
    end
  end
  run_until_checked(u_core.checked + 200);
  stop_core();
  dict_report("dict_swap_loops");
  tb_measure("dict_swap_loops_interrupt_swaps", $sformatf("%0d", swaps));
  tb_measure("dict_swap_loops_again_swaps", $sformatf("%0d", agains));
  check_loop_predictions("dict_swap_loops");
endtask

// access rules

task automatic dict_removed_rules();
  logic [31:0] data;
  dict_write(REG_DICT_CTRL, 32'd1);
  dict_read_check(REG_DICT_CTRL);
  dict_read_check(REG_DICT_STATUS);
  dict_write(REG_DICT_STATUS, 32'd1);
  for (int n = 0; n < 8; n++) begin
    dict_write(REG_DICT_ALT + 12'(4 * rng_range(0, 255)), rng32());
    dict_write(REG_DICT + 12'(4 * rng_range(0, 255)), rng32());
    dict_read_check(REG_DICT_ALT + 12'(4 * rng_range(0, 255)));
    dict_read_check(REG_DICT + 12'(4 * rng_range(0, 255)));
  end
  dict_write(REG_DICT_ALT + 12'h10, rng32(), 1'b0, 4'b0111);
  dict_write(REG_DICT_CTRL, 32'd1, 1'b0, 4'b0001);
  dict_read(REG_DICT_STATUS, data);
endtask

// one write of the given kind with its access phase in cycle at
task automatic dict_write_kind_at(input int kind, input longint unsigned at, input bit stopped_held = 1'b0);
  dict_wait_issue(at);
  case (kind)
    0: dict_write(REG_DICT_ALT + 12'(4 * rng_range(0, 255)), rng32());
    1: dict_write(REG_DICT_CTRL, 32'd1);
    default: dict_write(REG_DICT + 12'(4 * rng_range(0, 255)), rng32(), stopped_held);
  endcase
endtask

task automatic test_dict_access();
  gen_cfg          cfg;
  bit              done;
  longint unsigned armed;
  longint unsigned redirect;
  logic [31:0]     data;
  int              wait_index;
  cfg = dict_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h300 + 2 * rng_range(0, 7), 200);
  wait_index = 150;
  prog.bundles[wait_index].wait_kind = WAIT_SLEEP;
  prog.encode_all();
  use_core_defaults();
  dict_alt_fill = 1'b1;
  dict_clear_counts();
  bring_up(prog, 1'b0, 1'b0);
  if (!DECOMP_EN) begin
    dict_removed_rules();
    u_q.request(done);
    dict_removed_rules();
    u_q.exit(done);
    boot_at(prog.entry);
    dict_removed_rules();
    run_until_checked(100);
    stop_core();
    return;
  end

  // held after reset and stopped: the read-only and strobe rules, SWAP written 0
  u_q.request(done);
  if (!done) tb_fail("Q-Channel request not accepted");
  dict_write(REG_DICT_STATUS, 32'd1);
  dict_write(REG_DICT_ALT + 12'h24, rng32(), 1'b0, 4'b1110);
  dict_write(REG_DICT_CTRL, 32'd1, 1'b0, 4'b0011);
  dict_write(REG_DICT + 12'h24, rng32(), 1'b1, 4'b0001);
  dict_write(REG_DICT_CTRL, 32'd0);
  dict_read_check(REG_DICT_STATUS);
  dict_write(REG_DICT + 12'(4 * rng_range(0, 255)), rng32(), 1'b1);

  // armed with no redirect: every write refused, reads allowed
  dict_write(REG_DICT_CTRL, 32'd1);
  armed = dict_access_cycle;
  dict_read_check(REG_DICT_STATUS);
  dict_read_check(REG_DICT_CTRL);
  for (int n = 0; n < 4; n++) begin
    dict_write(REG_DICT + 12'(4 * rng_range(0, 255)), rng32(), 1'b1);
    dict_write(REG_DICT_ALT + 12'(4 * rng_range(0, 255)), rng32());
    dict_write(REG_DICT_CTRL, 32'd1);
    dict_write(REG_DICT_CTRL, 32'd0);
    dict_sample_reads(1);
  end
  u_q.exit(done);

  // the boot redirect exchanges
  boot_at(prog.entry);
  dict_wait_exchange(armed);
  if (model.swap_redirect_in() != u_core.last_redirect) tb_fail("the swap was not made at the boot redirect");
  dict_sample_reads(4);
  run_until_checked(40);

  // each kind of write, and PENDING, in the cycles around the exchange
  for (int kind = 0; kind < 3; kind++) begin
    for (int offset = -1; offset <= 2; offset++) begin
      repeat (rng_range(2, 6)) @(posedge clk);
      dict_arm_with_redirect(3, armed, redirect);
      dict_write_kind_at(kind, redirect + longint'(offset));
      while (cycle_now < redirect + 3) @(posedge clk);
      if (model.swap_redirect_in() != redirect) tb_fail($sformatf("the swap armed in cycle %0d missed its redirect", armed));
      dict_settle();
    end
  end
  for (int offset = 0; offset <= 3; offset++) begin
    repeat (rng_range(2, 6)) @(posedge clk);
    dict_arm_with_redirect(2, armed, redirect);
    dict_wait_issue(redirect + longint'(offset));
    dict_read_check(REG_DICT_STATUS);
    dict_read_check(REG_DICT_STATUS);
    dict_read_check(REG_DICT + 12'(4 * rng_range(0, 255)));
    dict_read_check(REG_DICT_ALT + 12'(4 * rng_range(0, 255)));
    dict_wait_exchange(armed);
  end

  // DICT written again once parked with nothing unresolved and stopped
  reg_park_quietly();
  u_q.request(done);
  for (int n = 0; n < 4; n++) dict_write(REG_DICT + 12'(4 * rng_range(0, 255)), rng32(), 1'b1);
  dict_sample_reads(2);
  u_q.exit(done);
  u_core.pulse_wake();
  u_core.auto_wake = 1'b1;
  run_until_checked(u_core.checked + 100);
  stop_core();
  dict_read(REG_DICT_STATUS, data);
  dict_report("dict_access");
  if (!dict_refused.exists("dict") || !dict_refused.exists("dict_alt") || !dict_refused.exists("swap")) begin
    tb_fail("not every kind of write was refused for a pending swap");
  end
endtask

// reset

// A reset from the falling edge in cycle first, for cycles cycles. With access set, a transfer
// starts in the first cycle after it: a DICT_STATUS read, or the arming write.
task automatic dict_reset_from(input longint unsigned first, input int cycles, input int access);
  while (u_core.cycle + 1 < first) @(negedge clk);
  if (u_core.cycle + 1 != first) tb_fail($sformatf("reset planned for cycle %0d starts late", first));
  reset_check_first = 1'b1;
  rst_n = 1'b0;
  u_core.watchdog_en = 1'b0;
  u_core.active = 1'b0;
  u_q.o_qreq_n = 1'b0;
  u_apb.busy = 1'b0;
  u_apb.idle();
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  model.ecc_reset();
  model.swap_reset(reset_first_cycle);
  model.clear_stacks();
  if (access == 1) dict_read_check(REG_DICT_STATUS);
  if (access == 2) dict_write(REG_DICT_CTRL, 32'd1);
  if (access != 0 && dict_access_cycle != reset_first_cycle + longint'(cycles) + 1) begin
    tb_fail($sformatf("access after reset in cycle %0d, not the second cycle after the reset", dict_access_cycle));
  end
  wait_init();
endtask

// load the program again after the TCM initialization and boot
task automatic dict_reboot();
  bit done;
  load_program(prog);
  u_core.calls.delete();
  u_q.exit(done);
  if (!done) tb_fail("Q-Channel exit not acknowledged");
  boot_at(prog.entry);
endtask

task automatic test_dict_reset();
  gen_cfg          cfg;
  longint unsigned armed;
  longint unsigned redirect;
  int unsigned     exchanges;
  cfg = dict_cfg();
  prog = new();
  prog.build_straight(cfg, TCM_BASE + 32'h300 + 2 * rng_range(0, 7), 200);
  use_core_defaults();
  dict_alt_fill = 1'b1;
  dict_clear_counts();
  bring_up(prog);
  run_until_checked(60);

  // pending, no redirect yet: the reset disarms, and the boot redirect swaps nothing
  dict_write(REG_DICT_CTRL, 32'd1);
  repeat (rng_range(2, 30)) @(posedge clk);
  dict_read_check(REG_DICT_STATUS);
  dict_reset_from(cycle_now + 2, rng_range(2, 6), 1);
  dict_read_check(REG_DICT_STATUS);
  dict_sample_reads(4);
  exchanges = model.swap_exchanges;
  dict_reboot();
  run_until_checked(u_core.checked + 150);
  if (model.swap_exchanges != exchanges) tb_fail("a swap armed before the reset was exchanged after it");

  // the reset in the exchange cycle, then in the cycle after it
  for (int offset = 1; offset <= 2; offset++) begin
    dict_write_alt_words(2);
    exchanges = model.swap_exchanges - model.swap_exchanges_undone;
    dict_arm_with_redirect(rng_range(0, 3), armed, redirect);
    dict_reset_from(redirect + longint'(offset), rng_range(2, 6), 0);
    exchanges = model.swap_exchanges - model.swap_exchanges_undone - exchanges;
    tb_measure($sformatf("dict_reset_exchange_kept_reset_in_t_plus_%0d", offset), $sformatf("%0d", exchanges));
    dict_read_check(REG_DICT_STATUS);
    dict_sample_reads(4);
    dict_reboot();
    run_until_checked(u_core.checked + 150);
  end

  // an arming write in the first cycle after a reset, exchanged by the boot redirect
  stop_core();
  dict_reset_from(cycle_now + 2, rng_range(2, 6), 2);
  armed = dict_access_cycle;
  dict_read_check(REG_DICT_STATUS);
  dict_reboot();
  dict_wait_exchange(armed);
  if (DECOMP_EN && model.swap_redirect_in() != u_core.last_redirect) begin
    tb_fail("the swap armed after reset was not made at the boot redirect");
  end
  run_until_checked(u_core.checked + 150);
  stop_core();
  dict_read_all();
  dict_report("dict_reset");
endtask

// targets with swaps and DICT_ALT writes running

task automatic test_dict_targets();
  dict_traffic_start();
  test_throughput();
  test_redirect_latency();
  test_wake();
  test_loop_zero_overhead();
  dict_traffic_stop();
  dict_traffic_count();
  dict_traffic_report("dict_targets");
  if (DECOMP_EN && dict_traffic_exchanges == 0) tb_fail("no swap was exchanged");
endtask

task automatic test_dict_static();
  dict_traffic_start();
  static_phase("dict_ready", 1'b0, 100, 0, 1500);
  static_phase("dict_backpressure", 1'b0, 60, 3, 1500);
  static_phase("dict_region_backpressure", 1'b1, 80, 4, 1500);
  dict_traffic_stop();
  dict_traffic_count();
  dict_traffic_report("dict_static");
  if (DECOMP_EN && dict_traffic_exchanges == 0) tb_fail("no swap was exchanged");
endtask

task automatic run_dict_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "dict_swap_random": fork test_dict_swap_random(); join
    "dict_swap_order":  fork test_dict_swap_order(); join
    "dict_alt_live":    fork test_dict_alt_live(); join
    "dict_swap_loops":  fork test_dict_swap_loops(); join
    "dict_access":      fork test_dict_access(); join
    "dict_reset":       fork test_dict_reset(); join
    "dict_targets":     fork test_dict_targets(); join
    "dict_static":      fork test_dict_static(); join
    default: found = 1'b0;
  endcase
endtask
