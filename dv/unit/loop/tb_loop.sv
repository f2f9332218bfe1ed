// Unit testbench of loop control, the loop buffer and the in-flight queue

module tb_loop;
  import gsi_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int HANDLER_PC = 32'h0000_8000;
  localparam int UNKNOWN = -1;

  // program held as bundles by parcel address
  typedef struct {
    header_t header;
    slot_t   slot[MAX_SLOTS];
    int      len;
  } bdesc_t;

  // bundle delivered and not yet resolved, with the architectural state before it
  typedef struct {
    int          pc;
    loop_stack_t stack;
    bit          faulted;
    bit          handler_end;
  } pending_t;

  // redirect chosen for the next cycle
  typedef enum int {
    REDIR_NONE,
    REDIR_SKIP,
    REDIR_INTERRUPT,
    REDIR_RETURN,
    REDIR_AGAIN,
    REDIR_BOOT
  } redir_e;

  // clock, reset and watchdog
  logic  clk;
  logic  rst_n;
  int    cycle;
  int    errors;
  string test_name;
  bit    trace;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // DUT ports
  logic               raw_valid;
  raw_bundle_t        raw;
  logic               raw_ready;
  logic               d_valid;
  bundle_t            d_bundle;
  logic               d_ready;
  logic               hold;
  logic               cut_hold;
  logic               decomp_hold;
  logic               d_load;
  bundle_t            d_load_bundle;
  logic               out_valid;
  bundle_t            out_bundle;
  logic               deliver;
  loop_stack_t        deliver_lstack;
  logic               deliver_replayed;

  // whether the presented bundle comes from the loop buffer
  assign deliver_replayed = u_loop.u_replay.rep_r;
  logic               inflight_full;
  logic               bundle_ready;
  logic               exe_valid;
  logic               exe_redirect;
  logic        [31:0] exe_target;
  logic               exe_taken;
  logic               exe_again;
  logic               exe_save;
  logic               exe_restore;
  loop_stack_t        exe_stack;
  restart_t           if_restart;
  loop_stack_t        if_next_lstack;
  logic               if_next_valid;
  logic        [ 1:0] if_loop_pop;
  logic               if_faulted;
  loop_stack_t        saved_stack;
  logic               restart_valid;
  restart_t           restart;
  logic               loop_restart_valid;
  logic               parked;
  logic               wake;
  logic               wake_taken;
  logic               wake_pending;
  logic               wake_clear;
  logic               replay_parked;
  logic               lbuf_en;
  logic               cfg_write;
  logic               cfg_request;
  bit                 cfg_fetch_park;
  logic               train_valid;
  train_t             train;
  logic               wait_resolved;

  gsi_decomp #(
      .DECOMP_EN(1'b1)
  ) u_decomp (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (exe_redirect || loop_restart_valid),
      .i_raw_valid  (raw_valid),
      .i_raw        (raw),
      .o_raw_ready  (raw_ready),
      .o_valid      (d_valid),
      .o_bundle     (d_bundle),
      .i_ready      (d_ready),
      .i_hold       (decomp_hold),
      .o_load       (d_load),
      .o_load_bundle(d_load_bundle),
      .i_dict_we    (1'b0),
      .i_dict_alt   (1'b0),
      .i_dict_addr  ('0),
      .i_dict_wdata ('0),
      .o_dict_rdata (),
      .i_dict_swap  (1'b0)
  );

  gsi_inflight u_inflight (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_deliver            (deliver),
      .i_deliver_bundle     (out_bundle),
      .i_deliver_lstack     (deliver_lstack),
      .o_full               (inflight_full),
      .i_exe_valid          (exe_valid),
      .i_exe_redirect       (exe_redirect),
      .i_exe_target         (exe_target),
      .i_exe_taken          (exe_taken),
      .i_exe_train          (1'b0),
      .i_exe_again          (exe_again),
      .o_restart            (if_restart),
      .o_restart_next_lstack(if_next_lstack),
      .o_restart_next_valid (if_next_valid),
      .o_restart_loop_pop   (if_loop_pop),
      .o_restart_faulted    (if_faulted),
      .o_train_valid        (train_valid),
      .o_train              (train),
      .o_wait_resolved      (wait_resolved)
  );

  gsi_loop u_loop (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_lbuf_en           (lbuf_en),
      .i_cfg_write         (cfg_write),
      .i_d_valid           (d_valid),
      .i_d_bundle          (d_bundle),
      .i_d_load            (d_load),
      .i_d_load_bundle     (d_load_bundle),
      .i_x_valid           (raw_valid),
      .i_x_pred_taken      (raw.pred_taken),
      .i_x_corrected       (1'b0),
      .o_d_ready           (d_ready),
      .o_hold              (hold),
      .o_cut_hold          (cut_hold),
      .o_decomp_hold       (decomp_hold),
      .o_valid             (out_valid),
      .o_bundle            (out_bundle),
      .i_deliver           (deliver),
      .o_lstack            (deliver_lstack),
      .i_exe_redirect      (exe_redirect),
      .i_exe_valid         (exe_valid),
      .i_exe_taken         (exe_taken),
      .i_exe_again         (exe_again),
      .i_exe_loop_save     (exe_save),
      .i_exe_loop_restore  (exe_restore),
      .i_exe_loop_stack    (exe_stack),
      .i_exe_restart       (if_restart),
      .i_exe_next_lstack   (if_next_lstack),
      .i_exe_next_valid    (if_next_valid),
      .i_exe_loop_pop      (if_loop_pop),
      .i_exe_faulted       (if_faulted),
      .o_loop_stack        (saved_stack),
      .o_restart_valid     (restart_valid),
      .o_restart           (restart),
      .o_loop_restart_valid(loop_restart_valid),
      .i_parked            (parked),
      .i_wake              (wake),
      .i_wake_pending      (wake_pending),
      .o_wake_taken        (wake_taken),
      .o_wake_clear        (wake_clear),
      .o_loop_park         (),
      .o_loop_release      (),
      .o_park_defer        (),
      .o_replay_parked     (replay_parked)
  );

  assign deliver   = out_valid && !inflight_full && bundle_ready && !exe_redirect;

  // configuration writes are accepted only while delivery is held
  assign cfg_write = cfg_request && (replay_parked || (parked && !hold && cfg_fetch_park));

  // program
  bdesc_t prog     [int];
  int     cursor;
  int     prog_end;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endtask

  function automatic bdesc_t fetch(int pc);
    bdesc_t b;
    if (prog.exists(pc)) return prog[pc];
    b.header  = '0;
    b.slot[0] = slot_t'(pc * 7);
    b.slot[1] = '0;
    b.slot[2] = '0;
    b.slot[3] = '0;
    b.len     = 3;
    return b;
  endfunction

  function automatic int emit(header_t header, slot_t slot[MAX_SLOTS]);
    bdesc_t b;
    int     pc;
    b.header = header;
    b.slot   = slot;
    b.len    = int'(bundle_len(header));
    pc       = cursor;
    prog[pc] = b;
    cursor += b.len;
    return pc;
  endfunction

  function automatic int plain(int slots = 1, int wait_kind = 0);
    header_t header;
    slot_t   slot   [MAX_SLOTS];
    header           = '0;
    header.slots_m1  = 2'(slots - 1);
    header.wait_kind = wait_kind_e'(wait_kind);
    header.decode    = 2'($urandom);
    for (int i = 0; i < MAX_SLOTS; i++) slot[i] = (i < slots) ? slot_t'($urandom) : '0;
    return emit(header, slot);
  endfunction

  function automatic void plains(int count);
    for (int i = 0; i < count; i++) void'(plain($urandom_range(1, 4)));
  endfunction

  // setup whose length is filled in by close_loop
  function automatic int setup(int count, bit buffered, int slots = 1);
    header_t header;
    slot_t   slot   [MAX_SLOTS];
    header          = '0;
    header.slots_m1 = 2'(slots - 1);
    header.ctrl     = CTRL_LOOP;
    for (int i = 0; i < MAX_SLOTS; i++) slot[i] = (i < slots) ? slot_t'($urandom) : '0;
    slot[slots-1] = {5'd0, buffered, 10'd0, 16'(count)};
    return emit(header, slot);
  endfunction

  function automatic void close_loop(int setup_pc, int length = UNKNOWN);
    bdesc_t b;
    int     last;
    b    = prog[setup_pc];
    last = int'(b.header.slots_m1);
    if (length == UNKNOWN) length = cursor - (setup_pc + b.len);
    b.slot[last][25:16] = 10'(length);
    prog[setup_pc]      = b;
  endfunction

  function automatic int jump(int target, int pop);
    header_t header;
    slot_t   slot   [MAX_SLOTS];
    header          = '0;
    header.ctrl     = CTRL_JUMP;
    header.loop_pop = 2'(pop);
    for (int i = 0; i < MAX_SLOTS; i++) slot[i] = '0;
    slot[0] = {8'h00, 24'(target - cursor)};
    return emit(header, slot);
  endfunction

  function automatic void set_jump(int pc, int target);
    bdesc_t b;
    b               = prog[pc];
    b.slot[0][23:0] = 24'(target - pc);
    prog[pc]        = b;
  endfunction

  function automatic raw_bundle_t make_raw(int pc, loop_stack_t lpred, int pred_next,
                                           bit pred_taken);
    raw_bundle_t r;
    bdesc_t      b;
    b            = fetch(pc);
    r            = '0;
    r.pc         = pc_t'(pc);
    r.len        = bundle_len_t'(b.len);
    r.parcels[0] = b.header;
    for (int i = 0; i <= int'(b.header.slots_m1); i++) begin
      r.parcels[1+2*i] = b.slot[i][15:0];
      r.parcels[2+2*i] = b.slot[i][31:16];
    end
    r.pred_next  = pc_t'(pred_next);
    r.pred_taken = pred_taken;
    r.lbuf_en    = lbuf_en;
    r.ckpt.lpred = lpred;
    return r;
  endfunction

  // architectural loop rules, level 0 outermost

  function automatic int depth_of(loop_stack_t stack);
    int depth;
    depth = 0;
    for (int i = 0; i < LOOP_LEVELS; i++) if (stack[i].valid) depth = i + 1;
    return depth;
  endfunction

  // One bundle executed in order: its fault, the next address and the stack after it.
  function automatic void arch_step(int pc, inout loop_stack_t stack, output bit fault,
                                    output int next);
    bdesc_t     b;
    int         seq;
    int         depth;
    bit         any_match;
    loop_slot_t s;
    b         = fetch(pc);
    seq       = pc + b.len;
    depth     = depth_of(stack);
    any_match = 1'b0;
    for (int i = 0; i < LOOP_LEVELS; i++) begin
      if (stack[i].valid && (int'(stack[i].loop_end) == seq)) any_match = 1'b1;
    end
    s     = loop_slot_t'(b.slot[b.header.slots_m1]);
    fault = 1'b0;
    next  = seq;
    if (b.header.ctrl == CTRL_LOOP) begin
      if ((s.count == 0) || (s.length == 0) || (depth == 3) || any_match) fault = 1'b1;
    end else if (is_transfer(b.header.ctrl)) begin
      if (any_match || (int'(b.header.loop_pop) > depth)) fault = 1'b1;
    end
    if (fault) return;
    if (b.header.ctrl == CTRL_LOOP) begin
      stack[depth].valid    = 1'b1;
      stack[depth].buffered = s.buffered;
      stack[depth].start    = pc_t'(seq);
      stack[depth].loop_end = pc_t'(seq + int'(s.length));
      stack[depth].count    = s.count;
    end else if (b.header.ctrl == CTRL_JUMP) begin
      for (int i = 0; i < int'(b.header.loop_pop); i++) stack[depth-1-i] = '0;
      next = pc + $signed(b.slot[0][23:0]);
    end else begin
      for (int i = depth - 1; i >= 0; i--) begin
        if (int'(stack[i].loop_end) != seq) break;
        if (stack[i].count == 1) begin
          stack[i] = '0;
        end else begin
          stack[i].count = stack[i].count - 1'b1;
          next           = int'(stack[i].start);
          break;
        end
      end
    end
  endfunction

  // front end: predicts in fetch order with the FTG's loop predictor (innermost level first,
  // buffered levels acting as count one)
  int          fe_pc;
  loop_stack_t fe_lp;
  int          fe_earliest;
  bit          fe_blocked;
  bit          fe_wait_seen;
  bit          fe_latch;
  bit          fe_park_done;

  function automatic void fe_predict(int pc, bit lbuf, inout loop_stack_t lp, output int next,
                                     output bit taken);
    bdesc_t     b;
    int         seq;
    loop_slot_t s;
    int         depth;
    b     = fetch(pc);
    seq   = pc + b.len;
    next  = seq;
    taken = 1'b0;
    depth = depth_of(lp);
    s     = loop_slot_t'(b.slot[b.header.slots_m1]);
    if (b.header.ctrl == CTRL_LOOP) begin
      if ((s.count != 0) && (s.length != 0) && (depth < 3)) begin
        lp[2]          = lp[1];
        lp[1]          = lp[0];
        lp[0].valid    = 1'b1;
        lp[0].buffered = s.buffered && lbuf;
        lp[0].start    = pc_t'(seq);
        lp[0].loop_end = pc_t'(seq + int'(s.length));
        lp[0].count    = s.count;
      end
    end else if (b.header.ctrl == CTRL_JUMP) begin
      for (int i = 0; i < int'(b.header.loop_pop); i++) begin
        lp[0] = lp[1];
        lp[1] = lp[2];
        lp[2] = '0;
      end
      next  = pc + $signed(b.slot[0][23:0]);
      taken = 1'b1;
    end else begin
      while (lp[0].valid && (int'(lp[0].loop_end) == seq)) begin
        if ((lp[0].count == 1) || lp[0].buffered) begin
          lp[0] = lp[1];
          lp[1] = lp[2];
          lp[2] = '0;
        end else begin
          lp[0].count = lp[0].count - 1'b1;
          next        = int'(lp[0].start);
          taken       = 1'b1;
          break;
        end
      end
    end
  endfunction

  // test state
  int          arch_pc;
  loop_stack_t arch_stack;
  pending_t    pending        [$];
  bit          in_handler;
  int          return_pc;
  loop_stack_t saved_expect;
  bit          saved_check;
  redir_e      redir_kind;
  int          redir_target;
  int          handler_end_pc;

  // knobs
  int          p_ready;
  int          p_resolve;
  int          p_interrupt;
  int          p_wake;
  int          p_again;
  int          p_cfg;
  int          p_lbuf;
  int          max_interrupts;
  int          n_interrupts;

  // delivery log
  int          log_pc         [$];
  int          log_cycle      [$];
  bit          log_replayed   [$];
  int          n_replayed;
  int          n_restarts;
  int          n_faults;
  int          n_waits;
  int          n_cfg_drops;
  int          n_lbuf_capture;
  int          n_lbuf_replay;
  int          now;
  int          wake_expect;
  int          wake_checks;

  task automatic reset_state(int start_pc);
    arch_pc      = start_pc;
    arch_stack   = '0;
    pending      = {};
    in_handler   = 1'b0;
    saved_check  = 1'b0;
    redir_kind   = REDIR_NONE;
    fe_pc        = start_pc;
    fe_lp        = '0;
    fe_earliest  = 0;
    fe_blocked   = 1'b0;
    fe_wait_seen = 1'b0;
    fe_latch     = 1'b0;
    fe_park_done = 1'b0;
    n_interrupts = 0;
    log_pc       = {};
    log_cycle    = {};
    log_replayed = {};
    wake_expect  = -1;
  endtask

  // one clock edge of the whole testbench
  bit          consumed;
  bit          fault;
  int          next;
  bit          taken;
  loop_stack_t lp;
  bit          wake_fe;
  bdesc_t      b;
  pending_t    entry;
  loop_stack_t stack_before;
  int          left;

  always @(posedge clk) begin
    if (!rst_n) begin
      raw_valid    <= 1'b0;
      raw          <= '0;
      parked       <= 1'b0;
      exe_valid    <= 1'b0;
      exe_redirect <= 1'b0;
      exe_save     <= 1'b0;
      exe_restore  <= 1'b0;
      exe_again    <= 1'b0;
      exe_taken    <= 1'b0;
      exe_target   <= '0;
      exe_stack    <= '0;
      wake         <= 1'b0;
      wake_pending <= 1'b0;
      cfg_request  <= 1'b0;
      bundle_ready <= 1'b1;
    end else begin
      consumed = raw_valid && raw_ready;
      wake_fe  = wake && !wake_taken;

      if (trace) begin
        if (deliver) begin
          $display("%0d: deliver %h rep %0d fault %0d pred %h cap %0d/%0d root %0d depth %0d", now,
                   out_bundle.pc * 2, deliver_replayed, out_bundle.fault, out_bundle.pred_next * 2,
                   u_loop.u_capture.cap_valid_r, u_loop.u_capture.capturing_r,
                   u_loop.u_capture.cap_root_r, u_loop.depth);
        end
        if (restart_valid) begin
          $display("%0d: restart to %h park %0d exe %0d", now, restart.target * 2, restart.park,
                   exe_redirect);
        end
        if (wake) $display("%0d: wake (taken %0d)", now, wake_taken);
        if (cfg_write) $display("%0d: configuration write", now);
      end

      // delivered bundle against the architectural stream
      if (deliver) begin
        stack_before = arch_stack;
        check(int'(out_bundle.pc) == arch_pc, $sformatf(
              "delivered %h, expected %h", out_bundle.pc * 2, arch_pc * 2));
        arch_step(arch_pc, arch_stack, fault, next);
        check(out_bundle.fault == (fault ? FAULT_LOOP : FAULT_NONE), $sformatf(
              "bundle %h fault %0d, expected loop fault %0d", arch_pc * 2, out_bundle.fault, fault
              ));
        check(deliver_lstack == stack_before, $sformatf("loop stack before %h differs", arch_pc * 2
              ));
        if (!fault) begin
          check(int'(out_bundle.pred_next) == next, $sformatf(
                "bundle %h predicts %h, next is %h", arch_pc * 2, out_bundle.pred_next * 2, next * 2
                ));
        end
        b                 = fetch(arch_pc);
        entry.pc          = arch_pc;
        entry.stack       = stack_before;
        entry.faulted     = fault;
        entry.handler_end = in_handler && (arch_pc == handler_end_pc);
        pending.push_back(entry);
        log_pc.push_back(arch_pc);
        log_cycle.push_back(now);
        log_replayed.push_back(deliver_replayed);
        if (deliver_replayed) n_replayed++;
        if (fault) n_faults++;
        if (b.header.wait_kind != WAIT_NONE) n_waits++;
        if (wake_expect >= 0) begin
          check(now == wake_expect, $sformatf(
                "wake to bundle took %0d cycles, expected 3", now - wake_expect + 3));
          wake_checks++;
          wake_expect = -1;
        end
        arch_pc = fault ? UNKNOWN : next;
      end
      if (loop_restart_valid) n_restarts++;

      // resolve and redirect seen in this cycle
      if (exe_valid && !exe_redirect) void'(pending.pop_front());
      if (exe_redirect) begin
        case (redir_kind)
          REDIR_SKIP: begin
            arch_pc    = redir_target;
            arch_stack = pending[0].stack;
          end
          REDIR_BOOT: begin
            arch_pc    = redir_target;
            arch_stack = '0;
          end
          REDIR_AGAIN: begin
            arch_pc    = pending[0].pc;
            arch_stack = pending[0].stack;
          end
          REDIR_INTERRUPT: begin
            if (pending.size() != 0) begin
              return_pc  = pending[0].pc;
              arch_stack = pending[0].stack;
            end else begin
              return_pc = arch_pc;
            end
            saved_expect = arch_stack;
            saved_check  = 1'b1;
            arch_stack   = '0;
            arch_pc      = HANDLER_PC;
            in_handler   = 1'b1;
          end
          REDIR_RETURN: begin
            arch_pc    = return_pc;
            arch_stack = saved_expect;
            in_handler = 1'b0;
          end
          default: check(1'b0, "redirect without a reason");
        endcase
        pending = {};
      end
      if (saved_check && !(exe_redirect && exe_save)) begin
        check(saved_stack == saved_expect, "saved loop stack differs");
      end

      // core: resolve in order, sometimes redirect
      exe_valid    <= 1'b0;
      exe_redirect <= 1'b0;
      exe_save     <= 1'b0;
      exe_restore  <= 1'b0;
      exe_again    <= 1'b0;
      exe_taken    <= 1'b0;
      redir_kind   <= REDIR_NONE;
      if (!exe_redirect) begin
        left = pending.size();
        if (left > 0 && pending[0].faulted) begin
          exe_valid    <= 1'b1;
          exe_redirect <= 1'b1;
          exe_target   <= (pending[0].pc + fetch(pending[0].pc).len) * 2;
          redir_kind   <= REDIR_SKIP;
          redir_target = pending[0].pc + fetch(pending[0].pc).len;
        end else if (left > 0 && pending[0].handler_end) begin
          exe_valid    <= 1'b1;
          exe_redirect <= 1'b1;
          exe_target   <= return_pc * 2;
          exe_restore  <= 1'b1;
          exe_stack    <= saved_expect;
          exe_taken    <= 1'b0;
          redir_kind   <= REDIR_RETURN;
        end else if (!in_handler && (n_interrupts < max_interrupts) && ($urandom_range(
                999
            ) < p_interrupt)) begin
          exe_redirect <= 1'b1;
          exe_save     <= 1'b1;
          exe_target   <= HANDLER_PC * 2;
          redir_kind   <= REDIR_INTERRUPT;
          n_interrupts++;
        end else if (left > 0 && ($urandom_range(999) < p_again)) begin
          exe_valid    <= 1'b1;
          exe_redirect <= 1'b1;
          exe_again    <= 1'b1;
          exe_target   <= pending[0].pc * 2;
          redir_kind   <= REDIR_AGAIN;
        end else if (left > 0 && ($urandom_range(99) < p_resolve)) begin
          exe_valid <= 1'b1;
          exe_taken <= (fetch(pending[0].pc).header.ctrl == CTRL_JUMP);
        end
      end

      // front end
      if (wake_clear) fe_latch = 1'b0;
      if (restart_valid) begin
        fe_pc        = int'(restart.target);
        fe_lp        = restart.ckpt.lpred;
        fe_earliest  = now + 3;
        fe_blocked   = restart.park;
        fe_wait_seen = 1'b0;
        fe_park_done = 1'b0;
        parked <= restart.park;
        if (wake_fe && !parked) fe_latch = 1'b1;
      end else begin
        // The FTG parks in the cycle after a wait bundle is first in X.
        if (raw_valid && (fetch(int'(raw.pc)).header.wait_kind != WAIT_NONE) && !fe_wait_seen) begin
          fe_wait_seen = 1'b1;
          parked <= 1'b1;
        end
        if (consumed) begin
          b  = fetch(fe_pc);
          lp = fe_lp;
          // the bundle leaving X keeps the LBUF_EN of its cut
          fe_predict(fe_pc, raw.lbuf_en, lp, next, taken);
          fe_lp = lp;
          fe_pc = next;
          if (b.header.wait_kind != WAIT_NONE) begin
            fe_blocked   = !fe_park_done;
            fe_wait_seen = 1'b0;
            fe_park_done = 1'b0;
          end
        end
        if (parked && (wake_fe || fe_latch)) begin
          parked <= 1'b0;
          fe_latch     = 1'b0;
          fe_blocked   = 1'b0;
          fe_park_done = 1'b1;
          if (fe_earliest < now + 2) fe_earliest = now + 2;
        end else if (!parked && wake_fe) begin
          fe_latch = 1'b1;
        end
      end
      lp = fe_lp;
      fe_predict(fe_pc, lbuf_en, lp, next, taken);
      // the aligner cuts into a free X only while the loop block lets it
      raw_valid    <= (now + 1 >= fe_earliest) && !fe_blocked && !(cut_hold && (consumed || !raw_valid));
      wake_pending <= fe_latch;
      raw          <= make_raw(fe_pc, fe_lp, next, taken);

      // stimulus
      bundle_ready <= ($urandom_range(99) < p_ready);
      wake         <= ($urandom_range(999) < p_wake);
      cfg_request  <= ($urandom_range(99) < p_cfg);
      if (replay_parked && cfg_write) n_cfg_drops++;
      // CTRL.LBUF_EN changes from the next cycle, after the bundle cut in this one took it.
      if ($urandom_range(999) < p_lbuf) begin
        lbuf_en <= !lbuf_en;
        if (u_loop.u_replay.rep_r) n_lbuf_replay++;
        else if (u_loop.u_capture.capturing_r) n_lbuf_capture++;
      end
      // A write in the wake's own cycle restarts the fetch, which takes one cycle more.
      if (replay_parked && wake && !cfg_write && (p_ready == 100)) wake_expect = now + 3;
      now++;
    end
  end

  // sequences
  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // run from start_pc until the architectural stream reaches end_pc
  task automatic run_program(int start_pc, int end_pc, int limit = 100000);
    int start;
    do_reset();
    reset_state(start_pc);
    // boot redirect
    @(negedge clk);
    redir_kind   = REDIR_BOOT;
    redir_target = start_pc;
    pending      = {};
    exe_redirect = 1'b1;
    exe_target   = start_pc * 2;
    start        = cycle;
    while ((arch_pc != end_pc || in_handler) && (cycle - start < limit)) @(posedge clk);
    check(arch_pc == end_pc, $sformatf("program did not reach %h (at %h)", end_pc * 2, arch_pc * 2
          ));
    repeat (20) @(posedge clk);
  endtask

  function automatic int first_delivery(int pc, int from = 0);
    for (int i = from; i < log_pc.size(); i++) if (log_pc[i] == pc) return i;
    return -1;
  endfunction

  task automatic defaults();
    p_ready        = 100;
    p_resolve      = 100;
    p_interrupt    = 0;
    p_wake         = 0;
    p_again        = 0;
    p_cfg          = 0;
    p_lbuf         = 0;
    cfg_fetch_park = 1'b1;
    max_interrupts = 0;
    lbuf_en        = 1'b1;
  endtask

  // N bundles x M iterations of a buffered loop take N x M cycles
  task automatic timed_loop(int n, int m, bit buffered, int expect_cycles);
    int s;
    int first;
    int fall;
    int i0;
    int i1;
    prog.delete();
    cursor = 32'h100;
    plains(4);
    s = setup(m, buffered);
    for (int i = 0; i < n; i++) void'(plain($urandom_range(1, 4)));
    close_loop(s);
    first = s + prog[s].len;
    fall  = cursor;
    plains(6);
    prog_end = cursor;
    run_program(32'h100, prog_end);
    i0 = first_delivery(first);
    i1 = first_delivery(fall);
    check(i0 >= 0 && i1 >= 0, "loop not delivered");
    // the bundles after the fall-through follow it without a gap
    if (i1 >= 0 && i1 + 2 < log_cycle.size()) begin
      check(log_cycle[i1+2] - log_cycle[i1] == 2, $sformatf(
            "bundles after the fall-through of a %0d x %0d loop took %0d cycles", n, m,
            log_cycle[i1+2] - log_cycle[i1]));
    end
    if (i0 >= 0 && i1 >= 0) begin
      check(log_cycle[i1] - log_cycle[i0] == expect_cycles, $sformatf(
            "%0d x %0d loop (buffered %0d) took %0d cycles, expected %0d",
            n,
            m,
            buffered,
            log_cycle[i1] - log_cycle[i0],
            expect_cycles
            ));
    end
  endtask

  task automatic test_timing();
    int ns[$] = '{1, 2, 3, 7, 16, 33, 63, 64};
    defaults();
    foreach (ns[k]) begin
      timed_loop(ns[k], 1, 1'b1, ns[k]);
      timed_loop(ns[k], 2, 1'b1, ns[k] * 2);
      timed_loop(ns[k], 5, 1'b1, ns[k] * 5);
    end
    timed_loop(1, 65535, 1'b1, 65535);
    timed_loop(64, 300, 1'b1, 64 * 300);
  endtask

  // nested buffered loops, shared ends at depth two and three
  task automatic test_nest();
    int a;
    int b;
    int c;
    int counts[4][3] = '{'{1, 1, 2}, '{2, 1, 1}, '{2, 3, 2}, '{3, 1, 4}};
    defaults();
    foreach (counts[k]) begin
      int first;
      int fall;
      int n_body;
      prog.delete();
      cursor = 32'h200;
      plains(3);
      a = setup(counts[k][0], 1'b1);
      plains(2);
      b = setup(counts[k][1], 1'b1);
      void'(plain(2));
      c = setup(counts[k][2], 1'b1);
      plains(3);
      close_loop(c);
      close_loop(b);
      close_loop(a);
      fall = cursor;
      plains(5);
      prog_end = cursor;
      run_program(32'h200, prog_end);
      // inner body 3, middle 1 + setup + inner, outer 2 + setup + middle
      n_body = counts[k][0] * (2 + 1 + counts[k][1] * (1 + 1 + counts[k][2] * 3));
      first  = first_delivery(a + prog[a].len);
      check(log_cycle[first_delivery(fall)] - log_cycle[first] == n_body, $sformatf(
            "nested loop %0d took %0d cycles, expected %0d",
            k,
            log_cycle[first_delivery(
                fall
            )] - log_cycle[first],
            n_body
            ));
    end
    // two levels ending on one bundle inside a third
    prog.delete();
    cursor = 32'h300;
    a      = setup(3, 1'b1);
    b      = setup(2, 1'b1);
    c      = setup(2, 1'b1);
    plains(2);
    close_loop(c);
    close_loop(b);
    void'(plain(1));
    close_loop(a);
    plains(4);
    prog_end = cursor;
    run_program(32'h300, prog_end);
  endtask

  // unbuffered loops and the loop buffer switched off
  task automatic test_fetch();
    int a;
    int b;
    defaults();
    for (int pass = 0; pass < 2; pass++) begin
      prog.delete();
      cursor = 32'h400;
      a      = setup(3, pass == 1);
      plains(4);
      b = setup(4, 1'b0);
      plains(3);
      close_loop(b);
      close_loop(a);
      plains(4);
      prog_end = cursor;
      lbuf_en  = (pass == 0);
      run_program(32'h400, prog_end);
    end
  endtask

  // every loop fault, each skipped by the core
  task automatic test_fault();
    int a;
    int b;
    int c;
    int d;
    int j;
    defaults();
    prog.delete();
    cursor = 32'h500;
    a      = setup(0, 1'b1);
    close_loop(a, 4);
    a = setup(3, 1'b1);
    close_loop(a, 0);
    a = setup(2, 1'b1);
    b = setup(2, 1'b0);
    c = setup(2, 1'b1);
    void'(plain(1));
    d = setup(2, 1'b1);
    void'(plain(1));
    close_loop(d);
    void'(plain(1));
    close_loop(c);
    close_loop(b);
    close_loop(a);
    // pop past the depth
    a = setup(2, 1'b0);
    j = jump(0, 2);
    set_jump(j, cursor);
    void'(plain(1));
    close_loop(a);
    // transfer and setup on the last body parcel
    a = setup(2, 1'b0);
    void'(plain(1));
    j = jump(0, 0);
    set_jump(j, cursor);
    close_loop(a);
    a = setup(2, 1'b1);
    void'(plain(1));
    d = setup(2, 1'b1);
    close_loop(a);
    close_loop(d, 4);
    plains(4);
    prog_end = cursor;
    run_program(32'h500, prog_end);
    check(n_faults >= 8, $sformatf("only %0d loop faults", n_faults));
  endtask

  // a taken transfer out of a loop pops the levels it leaves
  task automatic test_pop();
    int a;
    int s;
    int j;
    defaults();
    prog.delete();
    cursor = 32'h600;
    a      = setup(3, 1'b0);
    for (int call = 0; call < 2; call++) begin
      s = setup(10, 1'b0);
      plains(2);
      j = jump(0, 1);
      void'(plain(1));
      close_loop(s);
      set_jump(j, cursor);
      s = setup(3, 1'b1);
      plains(2);
      close_loop(s);
    end
    void'(plain(1));
    close_loop(a);
    plains(4);
    prog_end = cursor;
    run_program(32'h600, prog_end);
  endtask

  // handler code with three nested buffered loops
  task automatic build_handler();
    int a;
    int b;
    int c;
    int keep;
    keep   = cursor;
    cursor = HANDLER_PC;
    a      = setup(2, 1'b1);
    b      = setup(2, 1'b1);
    c      = setup(3, 1'b1);
    plains(2);
    close_loop(c);
    void'(plain(1));
    close_loop(b);
    close_loop(a);
    handler_end_pc = plain(1);
    cursor         = keep;
  endtask

  task automatic test_interrupt();
    int a;
    int b;
    int c;
    defaults();
    for (int seedpass = 0; seedpass < 6; seedpass++) begin
      prog.delete();
      cursor = 32'h700;
      a      = setup(4, 1'b1);
      b      = setup(3, 1'b1);
      c      = setup(5, 1'b1);
      plains(3);
      close_loop(c);
      void'(plain(1));
      close_loop(b);
      plains(2);
      close_loop(a);
      plains(4);
      prog_end = cursor;
      build_handler();
      p_interrupt    = 30;
      max_interrupts = 3;
      p_resolve      = 60;
      run_program(32'h700, prog_end);
      check(n_interrupts > 0, "no interrupt taken");
    end
  endtask

  // a buffered loop longer than the buffer, and one with a transfer
  task automatic test_overflow();
    int a;
    int j;
    defaults();
    prog.delete();
    cursor = 32'h800;
    a      = setup(3, 1'b1);
    for (int i = 0; i < 70; i++) void'(plain(1));
    close_loop(a);
    // one bundle more than the buffer holds, the loop end being the one that does not fit
    a = setup(3, 1'b1);
    for (int i = 0; i < 65; i++) void'(plain(1));
    close_loop(a);
    a = setup(3, 1'b1);
    plains(2);
    j = jump(0, 0);
    set_jump(j, cursor);
    void'(plain(1));
    close_loop(a);
    plains(4);
    prog_end = cursor;
    run_program(32'h800, prog_end);
    check(n_restarts >= 3, $sformatf("only %0d loop restarts", n_restarts));
  endtask

  // wait bundles mid-body and at the end of buffered loops, waking three cycles ahead
  task automatic test_wait();
    int a;
    defaults();
    for (int pass = 0; pass < 3; pass++) begin
      prog.delete();
      cursor = 32'h900;
      a      = setup(4, 1'b1);
      void'(plain(1));
      if (pass != 1) void'(plain(1, 1));
      void'(plain(2));
      if (pass != 0) void'(plain(1, 2));
      close_loop(a);
      plains(4);
      prog_end = cursor;
      p_wake   = 60;
      p_cfg    = (pass == 2) ? 50 : 0;
      run_program(32'h900, prog_end);
    end
  endtask

  // a dictionary or region write while parked in replay
  task automatic test_dict_write();
    int a;
    defaults();
    prog.delete();
    cursor = 32'hA00;
    a      = setup(6, 1'b1);
    plains(2);
    void'(plain(1, 1));
    void'(plain(1));
    close_loop(a);
    plains(4);
    prog_end       = cursor;
    p_wake         = 40;
    p_cfg          = 100;
    cfg_fetch_park = 1'b0;
    run_program(32'hA00, prog_end);
    check(n_cfg_drops > 0, "no write while parked in replay");
  endtask

  // redirects that run a bundle again inside and around buffered loops
  task automatic test_redirect();
    int a;
    int b;
    defaults();
    prog.delete();
    cursor = 32'hB00;
    a      = setup(5, 1'b1);
    plains(3);
    b = setup(3, 1'b1);
    plains(2);
    close_loop(b);
    close_loop(a);
    plains(4);
    prog_end  = cursor;
    p_again   = 20;
    p_resolve = 50;
    run_program(32'hB00, prog_end);
  endtask

  // random nest of loops
  function automatic void random_body(int depth, int budget, ref int bundles);
    int items;
    items = $urandom_range(1, 6);
    for (int i = 0; i < items && bundles < budget; i++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 25 && depth < 3) begin
        int s;
        int inner;
        bit buffered;
        s     = setup($urandom_range(1, 4), 1'b0);
        inner = 0;
        random_body(depth + 1, budget, inner);
        if (inner == 0) begin
          void'(plain(1));
          inner = 1;
        end
        close_loop(s);
        buffered = (inner <= 64) ? ($urandom_range(9) != 0) : ($urandom_range(3) == 0);
        prog[s].slot[prog[s].header.slots_m1][26] = buffered;
        bundles += inner + 1;
      end else if (pick < 30) begin
        void'(plain($urandom_range(1, 4), $urandom_range(1, 2)));
        bundles++;
      end else begin
        void'(plain($urandom_range(1, 4)));
        bundles++;
      end
    end
  endfunction

  task automatic test_random();
    for (int round = 0; round < 8; round++) begin
      int bundles;
      defaults();
      prog.delete();
      cursor  = 32'h1000;
      bundles = 0;
      random_body(0, 60 + $urandom_range(40), bundles);
      void'(plain(1));
      prog_end = cursor;
      build_handler();
      p_ready        = $urandom_range(60, 100);
      p_resolve      = $urandom_range(30, 100);
      p_wake         = 30;
      p_interrupt    = (round % 2) ? 5 : 0;
      max_interrupts = 4;
      p_again        = (round % 3 == 0) ? 5 : 0;
      p_cfg          = (round % 4 == 1) ? 30 : 0;
      lbuf_en        = (round != 5);
      run_program(32'h1000, prog_end, 200000);
    end
  endtask

  // An unbuffered setup inside a nested buffered loop drops the outer capture while the nested
  // level is live. Each of the two levels takes one loop restart and then runs from fetch, and in
  // the later outer iterations the nested level starts a capture of its own, which the setup
  // drops again, so it takes one restart there as well: 2 + 1 + 1 restarts.
  task automatic test_drop_nested();
    int a;
    int b;
    int c;
    int restarts_at_start;
    for (int pass = 0; pass < 2; pass++) begin
      defaults();
      p_ready = (pass == 0) ? 100 : 70;
      prog.delete();
      cursor = 32'hb00;
      plains(2);
      a = setup(3, 1'b1);
      void'(plain(1));
      b = setup(3, 1'b1);
      void'(plain(2));
      c = setup(2, 1'b0);
      plains(2);
      close_loop(c);
      void'(plain(1));
      close_loop(b);
      void'(plain(1));
      close_loop(a);
      plains(4);
      prog_end = cursor;
      restarts_at_start = n_restarts;
      run_program(32'hb00, prog_end);
      check(n_restarts - restarts_at_start == 4, $sformatf(
            "dropped nested capture took %0d loop restarts, expected 4", n_restarts - restarts_at_start));
    end
  endtask

  // CTRL.LBUF_EN flipped at random while loops capture, replay and run from fetch, with
  // interrupts, redirects, waits and configuration writes in replay
  task automatic test_lbuf_live();
    int rates[3] = '{15, 40, 120};
    for (int round = 0; round < 24; round++) begin
      int bundles;
      defaults();
      prog.delete();
      cursor  = 32'h1000;
      bundles = 0;
      random_body(0, 50 + $urandom_range(40), bundles);
      void'(plain(1));
      prog_end = cursor;
      build_handler();
      p_lbuf         = rates[round%3];
      p_ready        = (round < 3) ? 100 : $urandom_range(60, 100);
      p_resolve      = $urandom_range(30, 100);
      p_wake         = 30;
      p_interrupt    = (round % 2) ? 5 : 0;
      max_interrupts = 4;
      p_again        = (round % 3 == 2) ? 5 : 0;
      p_cfg          = (round % 4 == 3) ? 30 : 0;
      run_program(32'h1000, prog_end, 200000);
    end
    $display("LBUF_EN changes in capture %0d, in replay %0d", n_lbuf_capture, n_lbuf_replay);
    check(n_lbuf_capture > 10 && n_lbuf_replay > 10, "too few LBUF_EN changes in capture or replay");
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    defaults();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    trace = $test$plusargs("trace");
    case (test_name)
      "timing":     test_timing();
      "nest":       test_nest();
      "fetch":      test_fetch();
      "fault":      test_fault();
      "pop":        test_pop();
      "interrupt":  test_interrupt();
      "overflow":   test_overflow();
      "wait":       test_wait();
      "dict_write": test_dict_write();
      "redirect":   test_redirect();
      "random":     test_random();
      "lbuf_live":  test_lbuf_live();
      "drop_nested": test_drop_nested();
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase
    $display("replayed %0d, loop restarts %0d, loop faults %0d, waits %0d, writes in replay %0d",
             n_replayed, n_restarts, n_faults, n_waits, n_cfg_drops);
    $display("wakes in replay timed %0d", wake_checks);
    if (errors == 0) $display("PASSED");
    else $display("FAILED with %0d errors", errors);
    $finish;
  end

endmodule
