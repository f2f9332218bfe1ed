// Decode and execute stand-in: takes bundles, checks them against the model and resolves them
module decode_bfm
  import gsi_pkg::*;
  import gsi_model_pkg::*;
  import gen_pkg::*;
(
  input  logic             i_clk,
  input  logic             i_rst_n,

  // bundle port
  input  logic             i_bundle_valid,
  output logic             o_bundle_ready,
  input  logic [31:0]      i_bundle_addr,
  input  logic [3:0]       i_bundle_len,
  input  logic [15:0]      i_bundle_header,
  input  logic [3:0][31:0] i_bundle_slot,
  input  logic [3:0]       i_bundle_slot_valid,
  input  logic [31:0]      i_bundle_pred_next,
  input  logic [2:0]       i_bundle_fault,

  // execute port
  output logic             o_exe_valid,
  output logic             o_exe_redirect,
  output logic [31:0]      o_exe_target,
  output logic             o_exe_taken,
  output logic             o_exe_train,
  output logic             o_exe_again,
  output logic             o_exe_loop_save,
  output logic             o_exe_loop_restore,
  output loop_stack_t      o_exe_loop_stack,
  input  loop_stack_t      i_loop_stack,
  output logic             o_wake
);

  // one delivered bundle that execute has not resolved yet
  class core_entry;
    int unsigned     addr;
    longint unsigned resolve_at;
    bit              wrong_path;
    bit              fault;
    bit              mispredicted;
    bit              taken;
    int unsigned     next;           // architectural next address
    bit              has_count;
    int unsigned     count_before;
    int unsigned     serial;         // presentation number
    int unsigned     calls_before[$];
    model_loop_stack_t loops_before;
  endclass

  typedef struct {
    int unsigned     addr;
    longint unsigned cycle;
  } event_t;

  // attached by the test
  gsi_model        model;
  gsi_timing_model timing;
  code_image       prog;

  // settings
  bit              active;
  int unsigned     ready_percent = 100;
  int unsigned     resolve_min = 1;
  int unsigned     resolve_max = 1;
  int unsigned     interrupt_permille;
  int unsigned     again_permille;
  int unsigned     completed_redirect_permille;
  int unsigned     interrupt_anywhere_percent;
  int unsigned     spurious_wake_permille;
  int unsigned     wake_min = 1;
  int unsigned     wake_max = 1;
  bit              auto_wake = 1'b1;
  bit              train = 1'b1;
  int unsigned     train_percent = 100;
  bit              fault_resume_next;
  bit              timing_check;
  bit              timing_from_redirect;
  int unsigned     watchdog_limit = 400;
  bit              watchdog_en;
  int unsigned     fault_target;
  int unsigned     fault_targets[$];

  // state
  longint unsigned cycle;
  core_entry       pending[$];
  int unsigned     calls[$];
  bit              after_fault;
  bit              wrong_path;
  longint unsigned last_delivery;
  longint unsigned wake_at[$];
  longint unsigned resume_at[$];  // interrupts that resume at the oldest unresolved bundle
  bit              wake_request;
  bit              redirect_request;
  int unsigned     redirect_request_target;
  longint unsigned last_redirect;
  longint unsigned last_wake;
  bit              presenting;
  bit              timing_parked;

  // results
  int unsigned     checked;
  int unsigned     delivered_total;
  int unsigned     mispredicts;
  int unsigned     interrupts;
  int unsigned     agains;
  int unsigned     completed_redirects;
  int unsigned     faults;
  int unsigned     wakes;
  int unsigned     wrong_path_bundles;
  int unsigned     max_pending;
  event_t          deliver_log[$];
  event_t          present_log[$];
  event_t          fault_log[$];
  event_t          redirect_log[$];
  event_t          wake_log[$];
  bit              log_en = 1'b1;
  bit              trace;

  // loops: interrupt entry and return, and bundles without a transfer that were mispredicted
  bit                loop_save_request;
  bit                loop_restore_request;
  loop_stack_t       loop_restore_value;
  model_loop_stack_t saved_loops;
  int unsigned       loop_saves;
  int unsigned       loop_mispredicts;
  logic              next_exe_loop_save;
  logic              next_exe_loop_restore;

  // random interrupt entries with a loop save into a handler, and the return with the saved stack
  // once the handler's last bundle is delivered
  int unsigned       loop_interrupt_permille;
  int unsigned       loop_handler;
  int unsigned       loop_handler_end;
  int unsigned       loop_returns;
  bit                in_handler;
  bit                return_request;
  int unsigned       handler_resume;

  // Wake stress. Random wakes, wakes in the cycle a wait bundle is first presented (known from the
  // timing model a cycle ahead), a second wake in the next cycle, and interrupts in the cycle of a
  // wake or a few cycles after it. All are off while their percentages are zero.
  int unsigned     stress_wake_percent;
  int unsigned     stress_present_wake_percent;
  int unsigned     stress_pair_percent;
  int unsigned     stress_redirect_percent;
  int unsigned     stress_idle_wake;  // wake after this many cycles without a presentation
  longint unsigned last_present;

  // With wake_tokens set, a wake is given only while no earlier one is outstanding, so a wake lost
  // by the front end shows as a hang even without the timing model. The token is the outstanding
  // wake: it sits in the latch, or it has released the park of a wait bundle that has not completed
  // yet (held). A redirect that drops the held wait bundle puts it back in the latch, and the next
  // wait bundle to park takes it. It is spent when its wait bundle completes.
  bit              wake_tokens;
  bit              token;
  bit              token_held;
  int unsigned     token_serial;
  int unsigned     present_serial;
  int unsigned     d_serial;
  bit              last_parked;     // last bundle presented is a wait bundle not released yet
  bit              d_accepted;
  int unsigned     resolved_serial;  // last bundle completed
  longint unsigned d_accept;
  logic [31:0]     next_exe_serial;
  logic [31:0]     exe_serial;

  // A released park must give the next bundle three cycles after the release, or in the cycle
  // after the wait bundle is accepted if that is later (tight). A wait bundle that loops back on a
  // level the loop buffer can take may take a loop restart instead, which the ports do not show,
  // so it gets four cycles after the acceptance (loose). A park on a latched wake is released in X
  // or in the first parked cycle, so the first presentation stands in for the release, and only
  // the latest cycle is checked. After a wake in a parked cycle the tight cycle is exact.
  bit              bound_armed;
  int unsigned     bound_serial;
  longint unsigned bound_release;
  bit              bound_at_wake;
  longint unsigned bound_accept;
  bit              bound_accepted;
  bit              bound_tight;
  bit              d_tight;
  int unsigned     bounds_met;
  int unsigned     bounds_tight;
  int unsigned     bounds_loose;
  int unsigned     bounds_exact;
  int unsigned     bounds_skipped;
  int unsigned     tokens_given_back;
  int unsigned     tokens_taken_from_latch;
  int unsigned     present_wakes;
  int unsigned     paired_wakes;
  int unsigned     wake_redirects;

  initial trace = $test$plusargs("TRACE");

  // Ready can be withheld from one address, so a test can keep a chosen bundle in D. Only this
  // term is combinational. Tests write hold_en and hold_addr with nonblocking assignments after a
  // clock edge (or at the falling edge), so the design's flops and its assertions see one ready
  // value at that edge.
  logic            ready_r;
  bit              hold_en;
  int unsigned     hold_addr;

  assign o_bundle_ready = ready_r && !(hold_en && i_bundle_valid && i_bundle_addr == hold_addr);

  // next-cycle values, written to the port once per clock edge
  logic            next_exe_valid;
  logic            next_exe_redirect;
  logic [31:0]     next_exe_target;
  logic            next_exe_taken;
  logic            next_exe_train;
  logic            next_exe_again;
  logic            next_wake;

  initial begin
    ready_r            = 1'b0;
    o_exe_valid        = 1'b0;
    o_exe_redirect     = 1'b0;
    o_exe_target       = '0;
    o_exe_taken        = 1'b0;
    o_exe_train        = 1'b0;
    o_exe_again        = 1'b0;
    o_exe_loop_save    = 1'b0;
    o_exe_loop_restore = 1'b0;
    o_exe_loop_stack   = '0;
    o_wake             = 1'b0;
  end

  function automatic void fail(string reason);
    tb_fail($sformatf("cycle %0d: %s", cycle, reason));
  endfunction

  // scoreboard
  function automatic string compare(exp_bundle_t exp);
    string diff;
    diff = "";
    if (i_bundle_addr !== exp.addr) begin
      diff = {diff, $sformatf(" addr 0x%08h/0x%08h", i_bundle_addr, exp.addr)};
    end
    if (i_bundle_fault !== exp.fault) begin
      diff = {diff, $sformatf(" fault %0d/%0d", i_bundle_fault, exp.fault)};
    end
    if (exp.fault != FAULT_CODE_NONE) return diff;
    if (i_bundle_len !== exp.len) diff = {diff, $sformatf(" len %0d/%0d", i_bundle_len, exp.len)};
    if (i_bundle_header !== exp.header) begin
      diff = {diff, $sformatf(" header 0x%04h/0x%04h", i_bundle_header, exp.header)};
    end
    if (i_bundle_slot_valid !== exp.slot_valid) begin
      diff = {diff, $sformatf(" slot_valid %b/%b", i_bundle_slot_valid, exp.slot_valid)};
    end
    for (int i = 0; i < 4; i++) begin
      if (exp.slot_valid[i] && i_bundle_slot[i] !== exp.slot[i]) begin
        diff = {diff, $sformatf(" slot%0d 0x%08h/0x%08h", i, i_bundle_slot[i], exp.slot[i])};
      end
    end
    return diff;
  endfunction

  // drop entries from index first on, putting back the core state they changed
  function automatic void drop_from(int first);
    for (int i = pending.size() - 1; i >= first; i--) begin
      if (!pending[i].wrong_path) begin
        if (pending[i].has_count) prog.set_count(pending[i].addr, pending[i].count_before);
        calls = pending[i].calls_before;
        if (model.loops_enabled) model.load_loop_stack(pending[i].loops_before);
      end
    end
    while (pending.size() > first) void'(pending.pop_back());
    wrong_path = 1'b0;
    after_fault = 1'b0;
  endfunction

  // the bundle taken in this cycle
  function automatic void take_bundle();
    exp_bundle_t     exp;
    core_entry       entry;
    string           diff;
    bundle_desc      desc;
    int unsigned     target;
    int unsigned     pred_static;

    delivered_total++;
    last_delivery = cycle;
    if (trace) begin
      $display("core %0d: bundle 0x%08h len %0d header 0x%04h slots %h valid %b pred 0x%08h fault %0d%s",
               cycle, i_bundle_addr, i_bundle_len, i_bundle_header, i_bundle_slot,
               i_bundle_slot_valid, i_bundle_pred_next, i_bundle_fault, wrong_path ? " (wrong path)" : "");
    end
    if (log_en) deliver_log.push_back('{addr: i_bundle_addr, cycle: cycle});

    entry = new();
    entry.addr = i_bundle_addr;
    entry.serial = d_serial;
    d_accepted = 1'b1;
    d_accept = cycle;
    d_tight = i_bundle_fault == FAULT_CODE_NONE && i_bundle_pred_next == i_bundle_addr + 2 * i_bundle_len;
    if (bound_armed && bound_serial == d_serial) begin
      bound_accepted = 1'b1;
      bound_accept = cycle;
      bound_tight = d_tight;
    end
    entry.calls_before = calls;
    entry.loops_before = model.get_loop_stack();

    if (after_fault) begin
      fail($sformatf("bundle 0x%08h delivered after a faulted bundle and before a redirect",
                     i_bundle_addr));
    end
    if (pending.size() >= INFLIGHT_LIMIT) begin
      fail($sformatf("bundle 0x%08h delivered with %0d bundles unresolved", i_bundle_addr,
                     pending.size()));
    end
    if (pending.size() + 1 > max_pending) max_pending = pending.size() + 1;
    if (wrong_path) begin
      entry.wrong_path = 1'b1;
      wrong_path_bundles++;
      pending.push_back(entry);
      return;
    end

    exp = model.peek();
    diff = compare(exp);
    if (diff != "") begin
      fail($sformatf("bundle mismatch (seen/expected):%s", diff));
    end
    checked++;

    // faulted bundle: nothing may follow until our redirect
    if (exp.fault != FAULT_CODE_NONE) begin
      faults++;
      if (log_en) fault_log.push_back('{addr: exp.addr, cycle: cycle});
      model.retire(1'b0, 32'd0);
      entry.fault = 1'b1;
      entry.mispredicted = 1'b1;
      entry.next = (fault_targets.size() != 0) ? fault_targets.pop_front() : fault_target;
      // a fault handler that resumes after the faulted bundle
      if (fault_resume_next && prog.at.exists(exp.addr) && prog.at[exp.addr].index + 1 < prog.bundles.size()) begin
        entry.next = prog.bundles[prog.at[exp.addr].index + 1].addr;
      end
      after_fault = 1'b1;
      wrong_path = 1'b1;
      entry.resolve_at = resolve_time();
      pending.push_back(entry);
      return;
    end

    if (exp.static_mode) begin
      pred_static = model.static_pred_next(exp);
      if (i_bundle_pred_next !== pred_static) begin
        fail($sformatf("static pred_next 0x%08h, expected 0x%08h for bundle 0x%08h",
                       i_bundle_pred_next, pred_static, exp.addr));
      end
    end

    // architectural outcome
    desc = prog.at.exists(exp.addr) ? prog.at[exp.addr] : null;
    target = 32'd0;
    case (exp.kind)
      KIND_BRANCH: begin
        entry.taken = (desc != null) ? prog.direction(desc) : 1'b0;
        entry.has_count = 1'b1;
      end
      KIND_JUMP: entry.taken = 1'b1;
      KIND_CALL: begin
        entry.taken = 1'b1;
        calls.push_back(exp.seq_next);
      end
      KIND_RETURN: begin
        entry.taken = 1'b1;
        target = (calls.size() != 0) ? calls.pop_back() : prog.entry;
      end
      KIND_INDIRECT: begin
        entry.taken = 1'b1;
        target = (desc != null) ? prog.indirect_target(desc) : prog.entry;
        entry.has_count = 1'b1;
      end
      default: entry.taken = 1'b0;
    endcase
    if (entry.has_count) begin
      entry.count_before = prog.get_count(exp.addr);
      prog.set_count(exp.addr, entry.count_before + 1);
    end

    // The core keeps the call stack itself and hands every return target to the model, so the
    // model's own return stack is emptied after each bundle. Without this, a call or return
    // dropped by an interrupt would stay on the model's stack.
    model.retire(entry.taken, target);
    if (!model.loops_enabled) model.clear_stacks();
    else model.clear_return_stack();
    entry.next = model.pc();

    if (i_bundle_pred_next === entry.next && successor_fixed(exp, entry)) d_tight = 1'b1;
    if (bound_armed && bound_serial == d_serial) bound_tight = d_tight;

    if (i_bundle_pred_next !== entry.next) begin
      entry.mispredicted = 1'b1;
      wrong_path = 1'b1;
      mispredicts++;
      if (!kind_is_transfer(exp.kind)) begin
        loop_mispredicts++;
        if (loop_mispredicts <= 5) begin
          $display("core %0d: bundle 0x%08h without a transfer predicted 0x%08h, next is 0x%08h", cycle,
                   exp.addr, i_bundle_pred_next, entry.next);
        end
      end
    end

    if (in_handler && exp.addr == loop_handler_end) begin
      string diff;
      diff = loop_stack_diff(i_loop_stack, saved_loops);
      if (diff != "") fail($sformatf("o_loop_stack in the handler (seen/expected):%s", diff));
      return_request = 1'b1;
    end

    if (exp.wait_kind != WAIT_KIND_NONE && auto_wake) begin
      wake_at.push_back(cycle + longint'(rng_range(int'(wake_min), int'(wake_max))));
    end

    entry.resolve_at = resolve_time();
    pending.push_back(entry);
  endfunction

  // Only a loop-back on a level that the loop buffer can take leaves the successor of a wait bundle
  // open, between a loop restart, a replay and the end of a capture. A bundle predicted to run on
  // sequentially loops back on no level of the front end, so that one is fixed on any path.
  function automatic bit successor_fixed(exp_bundle_t exp, core_entry entry);
    if (entry.next == exp.seq_next) return 1'b1;
    foreach (entry.loops_before[i]) begin
      if (entry.loops_before[i].start == entry.next && entry.loops_before[i].buffered
          && (!entry.loops_before[i].from_fetch || model.lbuf_en)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic longint unsigned resolve_time();
    longint unsigned at;
    at = cycle + longint'(rng_range(int'(resolve_min), int'(resolve_max)));
    if (pending.size() != 0 && pending[pending.size()-1].resolve_at >= at) begin
      at = pending[pending.size()-1].resolve_at + 1;
    end
    return at;
  endfunction

  // redirect not tied to a bundle
  function automatic void plan_interrupt(int unsigned target);
    next_exe_valid = 1'b0;
    next_exe_redirect = 1'b1;
    next_exe_target = target;
    next_exe_taken = 1'b0;
    next_exe_train = 1'b0;
    next_exe_again = 1'b0;
    drop_from(0);
    model.restart(target);

    // interrupt entry saves the stack as restored and clears it, a return loads one
    if (loop_save_request) begin
      next_exe_loop_save = 1'b1;
      saved_loops = model.save_loop_stack();
      loop_saves++;
    end else if (loop_restore_request) begin
      next_exe_loop_restore = 1'b1;
      model.load_loop_stack(loop_stack_from_port(loop_restore_value, model.lbuf_en));
    end
    loop_save_request = 1'b0;
    loop_restore_request = 1'b0;
    last_redirect = cycle + 1;
    if (log_en) redirect_log.push_back('{addr: target, cycle: cycle + 1});
  endfunction

  // plan the execute port for the next cycle
  function automatic void plan_execute();
    core_entry head;
    int unsigned target;
    next_exe_valid = 1'b0;
    next_exe_redirect = 1'b0;
    next_exe_again = 1'b0;
    next_exe_taken = 1'b0;
    next_exe_train = 1'b0;

    // a redirect asked for by the test
    if (redirect_request) begin
      redirect_request = 1'b0;
      interrupts++;
      plan_interrupt(redirect_request_target);
      return;
    end
    if (!active) return;

    // an interrupt planned for this cycle
    if (resume_at.size() != 0 && resume_at[0] <= cycle + 1) begin
      void'(resume_at.pop_front());
      interrupts++;
      plan_interrupt((pending.size() != 0) ? pending[0].addr : model.pc());
      return;
    end

    // interrupt return with the stack the entry saved
    if (return_request) begin
      return_request = 1'b0;
      in_handler = 1'b0;
      loop_returns++;
      loop_restore_request = 1'b1;
      loop_restore_value = loop_stack_to_port(saved_loops);
      plan_interrupt(handler_resume);
      return;
    end

    // interrupt entry that saves the loop stack
    if (loop_interrupt_permille != 0 && !in_handler && !after_fault
        && rng_range(0, 999) < int'(loop_interrupt_permille)) begin
      handler_resume = (pending.size() != 0) ? pending[0].addr : model.pc();
      in_handler = 1'b1;
      interrupts++;
      loop_save_request = 1'b1;
      plan_interrupt(loop_handler);
      return;
    end

    // random interrupt: resume at the oldest unresolved bundle, or where we are
    if (interrupt_permille != 0 && rng_range(0, 999) < int'(interrupt_permille) && !after_fault) begin
      target = (pending.size() != 0) ? pending[0].addr : model.pc();
      // or an entry point anywhere in the program, as a handler would be
      if (rng_chance(int'(interrupt_anywhere_percent)) && prog.main_count != 0) begin
        target = prog.bundles[rng_range(0, prog.main_count - 1)].addr;
      end
      interrupts++;
      plan_interrupt(target);
      return;
    end

    if (pending.size() == 0) return;
    head = pending[0];
    if (head.wrong_path || head.resolve_at > cycle + 1) return;

    next_exe_valid = 1'b1;
    next_exe_serial = head.serial;
    next_exe_target = head.next;
    next_exe_taken = head.taken;
    next_exe_train = train && !head.fault && rng_chance(int'(train_percent));

    // re-execute: the bundle runs again from its own address
    if (!head.fault && again_permille != 0 && rng_range(0, 999) < int'(again_permille)) begin
      agains++;
      next_exe_redirect = 1'b1;
      next_exe_again = 1'b1;
      next_exe_target = head.addr;
      next_exe_train = 1'b0;
      next_exe_taken = 1'b0;
      drop_from(0);
      model.restart(head.addr);
      last_redirect = cycle + 1;
      if (log_en) redirect_log.push_back('{addr: head.addr, cycle: cycle + 1});
      return;
    end

    void'(pending.pop_front());
    if (head.mispredicted) begin
      next_exe_redirect = 1'b1;
      drop_from(0);
      if (head.fault) model.restart(head.next);
      last_redirect = cycle + 1;
      if (log_en) redirect_log.push_back('{addr: head.next, cycle: cycle + 1});
    end else if (completed_redirect_permille != 0
                 && rng_range(0, 999) < int'(completed_redirect_permille)) begin
      // interrupt taken after a completed bundle
      completed_redirects++;
      next_exe_redirect = 1'b1;
      drop_from(0);
      model.restart(head.next);
      last_redirect = cycle + 1;
      if (log_en) redirect_log.push_back('{addr: head.next, cycle: cycle + 1});
    end
  endfunction

  // wake pulses
  function automatic void plan_wake();
    bit wake;
    wake = wake_request;
    wake_request = 1'b0;
    if (active && spurious_wake_permille != 0 && rng_range(0, 999) < int'(spurious_wake_permille)) wake = 1'b1;
    while (wake_at.size() != 0 && wake_at[0] <= cycle + 1) begin
      void'(wake_at.pop_front());
      wake = 1'b1;
    end
    if (active) stress_wake(wake);
    next_wake = wake;
    if (wake && trace) $display("core %0d: wake in cycle %0d", cycle, cycle + 1);
    if (wake) begin
      wakes++;
      last_wake = cycle + 1;
      if (log_en) wake_log.push_back('{addr: 0, cycle: cycle + 1});
    end
  endfunction

  // a redirect that resumes at the oldest unresolved bundle, in the given cycle
  function automatic void add_resume(longint unsigned at);
    int position;
    position = 0;
    while (position < resume_at.size() && resume_at[position] <= at) position++;
    resume_at.insert(position, at);
  endfunction

  function automatic void stress_wake(inout bit wake);
    bit allowed;
    allowed = !wake_tokens || !token;
    if (!allowed) begin
      wake = 1'b0;
      return;
    end
    if (stress_wake_percent != 0 && rng_chance(int'(stress_wake_percent))) wake = 1'b1;
    if (stress_idle_wake != 0 && cycle + 1 - last_present >= longint'(stress_idle_wake)
        && (cycle + 1 - last_wake) >= longint'(stress_idle_wake)) begin
      wake = 1'b1;
    end

    // the cycle in which a wait bundle is first presented
    if (stress_present_wake_percent != 0 && timing_check && timing != null && !presenting
        && timing.expect_valid() && timing.expect_bundle().fault == 3'd0
        && (timing.expect_bundle().wait_kind == WAIT_KIND_SLEEP || timing.expect_bundle().wait_kind == WAIT_KIND_FRAME)
        && rng_chance(int'(stress_present_wake_percent))) begin
      wake = 1'b1;
      present_wakes++;
    end

    // back to back, never with tokens
    if (stress_pair_percent != 0 && !wake_tokens && !wake && last_wake == cycle
        && rng_chance(int'(stress_pair_percent))) begin
      wake = 1'b1;
      paired_wakes++;
    end

    if (stress_redirect_percent == 0 || after_fault) return;
    if (wake && !next_exe_valid && !next_exe_redirect && rng_chance(int'(stress_redirect_percent))) begin
      // an interrupt in the cycle of the wake
      interrupts++;
      wake_redirects++;
      plan_interrupt((pending.size() != 0) ? pending[0].addr : model.pc());
    end else if (wake && rng_chance(int'(stress_redirect_percent))) begin
      // or up to five cycles after it
      add_resume(cycle + 1 + longint'(rng_range(1, 5)));
    end else if (!wake && next_exe_redirect && rng_chance(int'(stress_redirect_percent))) begin
      // a wake in the cycle of a redirect
      wake = 1'b1;
      wake_redirects++;
    end
  endfunction

  // Port events of this cycle in the order the specification takes them: a first presentation,
  // the wake, then the resolve or redirect.
  function automatic void track_tokens(bit first_present);
    bit is_wait;
    if (first_present) begin
      present_serial++;
      d_serial = present_serial;
      d_accepted = 1'b0;
      last_present = cycle;
      is_wait = i_bundle_fault == 3'd0 && (i_bundle_header[11:10] == WAIT_KIND_SLEEP
                                           || i_bundle_header[11:10] == WAIT_KIND_FRAME);
      last_parked = is_wait;
      if (bound_armed && d_serial > bound_serial) begin
        bound_armed = 1'b0;
        if (!bound_accepted) fail("bundle presented after a released wait bundle that was not accepted");
        else check_bound();
      end
      if (is_wait && wake_tokens && token && !token_held) begin
        // parks with the latched wake
        token_held = 1'b1;
        token_serial = d_serial;
        last_parked = 1'b0;
        tokens_taken_from_latch++;
        arm_bound(cycle, 1'b0);
      end
    end

    if (o_wake) begin
      if (wake_tokens && token) fail("wake given while a wake was outstanding");
      if (wake_tokens) begin
        token = 1'b1;
        token_held = last_parked;
        if (last_parked) begin
          token_serial = d_serial;
          arm_bound(cycle, 1'b1);
          // a wait bundle resolved while parked spends the wake at once
          if (resolved_serial >= d_serial) token = 1'b0;
        end
      end
      last_parked = 1'b0;
    end

    if (o_exe_redirect) begin
      if (token && token_held) begin
        if (o_exe_valid && !o_exe_again && exe_serial == token_serial) begin
          token = 1'b0;
        end else begin
          token_held = 1'b0;
          tokens_given_back++;
        end
      end
      last_parked = 1'b0;
      bound_armed = 1'b0;
    end else if (o_exe_valid && token && token_held && exe_serial == token_serial) begin
      token = 1'b0;
    end
    if (o_exe_valid && !o_exe_again) resolved_serial = exe_serial;

    // the bound
    if (bound_armed && pending.size() + 1 >= INFLIGHT_LIMIT) begin
      bound_armed = 1'b0;
      bounds_skipped++;
    end
    if (bound_armed && bound_accepted && cycle > bound_latest()) begin
      fail($sformatf("wait bundle released in cycle %0d and accepted in cycle %0d, nothing presented by %0d (%s)",
                     bound_release, bound_accept, bound_latest(), bound_tight ? "tight" : "loose"));
    end
  endfunction

  function automatic void arm_bound(longint unsigned release_cycle, bit at_wake);
    bound_armed = 1'b1;
    bound_serial = d_serial;
    bound_release = release_cycle;
    bound_at_wake = at_wake;
    bound_accepted = d_accepted;
    bound_accept = d_accept;
    bound_tight = d_accepted && d_tight;
  endfunction

  function automatic longint unsigned bound_latest();
    longint unsigned after_accept;
    after_accept = bound_accept + (bound_tight ? 1 : 4);
    return (bound_release + 3 > after_accept) ? bound_release + 3 : after_accept;
  endfunction

  // the successor is presented in this cycle
  function automatic void check_bound();
    longint unsigned earliest;
    earliest = bound_release + 3;
    if (bound_tight && bound_accept + 1 > earliest) earliest = bound_accept + 1;
    if (bound_at_wake && cycle < earliest) begin
      fail($sformatf("successor of the wait bundle released by the wake in cycle %0d presented before %0d",
                     bound_release, earliest));
    end
    if (cycle > bound_latest()) begin
      fail($sformatf("successor of the wait bundle released in cycle %0d presented after %0d (%s)",
                     bound_release, bound_latest(), bound_tight ? "tight" : "loose"));
    end
    bounds_met++;
    if (bound_tight) bounds_tight++;
    else bounds_loose++;
    if (bound_tight && bound_at_wake) bounds_exact++;
  endfunction

  function automatic void check_timing();
    exp_bundle_t exp;

    // A model started while the front end still holds bundles knows none of them. It waits for
    // the next redirect and takes its cycle without comparing the port, because the redirect
    // empties every stage and the cycles are fixed from there on.
    if (timing_from_redirect && !o_exe_redirect) return;
    if (timing_from_redirect) begin
      timing_from_redirect = 1'b0;
      timing.step(timing_port_inputs());
      return;
    end

    if (i_bundle_valid !== timing.expect_valid()) begin
      fail($sformatf("timing: o_bundle_valid %b, timing model expects %b%s", i_bundle_valid,
                     timing.expect_valid(),
                     timing.expect_valid() ? $sformatf(" (bundle 0x%08h)", timing.expect_bundle().addr) : ""));
    end
    if (i_bundle_valid) begin
      exp = timing.expect_bundle();
      if (i_bundle_addr !== exp.addr) begin
        fail($sformatf("timing: bundle 0x%08h presented, timing model expects 0x%08h",
                       i_bundle_addr, exp.addr));
      end
    end
    if (timing.out_of_scope) fail("timing model left static TCM code");
    timing.trace = trace;
    if (trace && timing.expect_parked() != timing_parked) begin
      $display("core %0d: timing model %s", cycle, timing.expect_parked() ? "parks" : "leaves the park");
    end
    timing_parked = timing.expect_parked();
    timing.step(timing_port_inputs());
  endfunction

  function automatic timing_inputs_t timing_port_inputs();
    timing_inputs_t inputs;
    inputs.rst_n = i_rst_n;
    inputs.bundle_ready = o_bundle_ready;
    inputs.exe_valid = o_exe_valid;
    inputs.exe_redirect = o_exe_redirect;
    inputs.exe_target = o_exe_target;
    inputs.wake = o_wake;
    inputs.exe_again = o_exe_again;
    return inputs;
  endfunction

  always @(posedge i_clk) begin
    cycle++;

    if (timing_check && timing != null) check_timing();

    next_exe_valid = 1'b0;
    next_exe_redirect = 1'b0;
    next_exe_taken = 1'b0;
    next_exe_train = 1'b0;
    next_exe_again = 1'b0;
    next_wake = 1'b0;
    next_exe_loop_save = 1'b0;
    next_exe_loop_restore = 1'b0;
    next_exe_serial = '0;
    if (!i_rst_n) begin
      token = 1'b0;
      token_held = 1'b0;
      last_parked = 1'b0;
      bound_armed = 1'b0;
      last_present = cycle;
      pending.delete();
      wake_at.delete();
      resume_at.delete();
      wrong_path = 1'b0;
      after_fault = 1'b0;
      presenting = 1'b0;
      in_handler = 1'b0;
      return_request = 1'b0;
      last_delivery = cycle;
      ready_r <= 1'b0;
    end else begin
      // the model orders a dictionary swap against the redirects
      if (o_exe_redirect && model != null) model.note_redirect(cycle);

      // presentation, for the timing tests
      if (i_bundle_valid && !presenting && log_en) begin
        present_log.push_back('{addr: i_bundle_addr, cycle: cycle});
      end
      if (i_bundle_valid && !presenting && trace) $display("core %0d: presents 0x%08h", cycle, i_bundle_addr);
      track_tokens(i_bundle_valid && !presenting);
      presenting = i_bundle_valid && !(o_bundle_ready || o_exe_redirect);

      // a bundle presented in the cycle of a redirect is dropped on both sides
      if (i_bundle_valid && o_bundle_ready && !o_exe_redirect) take_bundle();

      plan_execute();
      plan_wake();
      ready_r <= active && rng_chance(int'(ready_percent));

      if (watchdog_en && cycle - last_delivery > longint'(watchdog_limit)) begin
        fail($sformatf("watchdog: no bundle delivered for %0d cycles", watchdog_limit));
      end
    end
    if (trace && next_exe_redirect) begin
      $display("core %0d: redirect to 0x%08h in cycle %0d (valid %b again %b)", cycle, next_exe_target,
               cycle + 1, next_exe_valid, next_exe_again);
    end
    o_exe_valid <= next_exe_valid;
    o_exe_redirect <= next_exe_redirect;
    o_exe_target <= next_exe_target;
    o_exe_taken <= next_exe_taken;
    o_exe_train <= next_exe_train;
    o_exe_again <= next_exe_again;
    exe_serial <= next_exe_serial;
    o_wake <= next_wake;
    o_exe_loop_save <= next_exe_loop_save;
    o_exe_loop_restore <= next_exe_loop_restore;
    if (next_exe_loop_restore) o_exe_loop_stack <= loop_restore_value;
  end

  // test controls

  // For a redirect in the first cycle after reset: called between clock edges, it drives the
  // port at once for the cycle that ends at the next edge.
  function automatic void force_redirect(input int unsigned target);
    o_exe_valid = 1'b0;
    o_exe_redirect = 1'b1;
    o_exe_target = target;
    next_exe_target = target;
    o_exe_taken = 1'b0;
    o_exe_train = 1'b0;
    o_exe_again = 1'b0;
    pending.delete();
    wrong_path = 1'b0;
    after_fault = 1'b0;
    model.restart(target);
    interrupts++;
    last_redirect = cycle + 1;
    last_delivery = cycle + 1;
    if (log_en) redirect_log.push_back('{addr: target, cycle: cycle + 1});
  endfunction

  task automatic redirect(input int unsigned target);
    redirect_request_target = target;
    redirect_request = 1'b1;
    @(posedge i_clk);
    while (redirect_request) @(posedge i_clk);
  endtask

  task automatic pulse_wake();
    wake_request = 1'b1;
    @(posedge i_clk);
    while (wake_request) @(posedge i_clk);
  endtask

  task automatic wait_checked(input int unsigned count);
    while (checked < count) @(posedge i_clk);
  endtask

  task automatic drain();
    while (pending.size() != 0) @(posedge i_clk);
  endtask

  function automatic void clear_logs();
    deliver_log.delete();
    present_log.delete();
    fault_log.delete();
    redirect_log.delete();
    wake_log.delete();
  endfunction

  function automatic void clear_counts();
    checked = 0;
    delivered_total = 0;
    mispredicts = 0;
    interrupts = 0;
    agains = 0;
    completed_redirects = 0;
    faults = 0;
    wakes = 0;
    wrong_path_bundles = 0;
    max_pending = 0;
    loop_saves = 0;
    loop_mispredicts = 0;
    loop_returns = 0;
    bounds_met = 0;
    bounds_tight = 0;
    bounds_loose = 0;
    bounds_exact = 0;
    bounds_skipped = 0;
    tokens_given_back = 0;
    tokens_taken_from_latch = 0;
    present_wakes = 0;
    paired_wakes = 0;
    wake_redirects = 0;
  endfunction

endmodule
