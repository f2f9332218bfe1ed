// Loop control and loop buffer
// We keep the three-level loop stack at delivery and update it for every bundle decode accepts.
// The first iteration of a buffered loop is written into the loop buffer as its bundles enter D,
// and from its first loop-back the replay sequencer reads the buffer one cycle ahead of delivery
// while the front end holds with the fall-through bundle in D. A loop-back that the front end did
// not predict restarts the FTG from D at the loop start. The capture writer, the replay sequencer
// and the park and wake of replayed wait bundles are modules of their own, and this one holds the
// stack, the presented bundle, the restart and the loop buffer macro between them.
module gsi_loop
  import gsi_pkg::*;
  import gsi_loop_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_lbuf_en,
    input  logic              i_cfg_write,
    input  logic              i_d_valid,
    input  bundle_t           i_d_bundle,
    input  logic              i_d_load,
    input  bundle_t           i_d_load_bundle,
    input  logic              i_x_valid,
    input  logic              i_x_pred_taken,
    input  logic              i_x_corrected,
    output logic              o_d_ready,
    output logic              o_hold,
    output logic              o_cut_hold,
    output logic              o_decomp_hold,
    output logic              o_valid,
    output bundle_t           o_bundle,
    input  logic              i_deliver,
    output loop_stack_t       o_lstack,
    input  logic              i_exe_redirect,
    input  logic              i_exe_valid,
    input  logic              i_exe_taken,
    input  logic              i_exe_again,
    input  logic              i_exe_loop_save,
    input  logic              i_exe_loop_restore,
    input  loop_stack_t       i_exe_loop_stack,
    input  restart_t          i_exe_restart,
    input  loop_stack_t       i_exe_next_lstack,
    input  logic              i_exe_next_valid,
    input  logic        [1:0] i_exe_loop_pop,
    input  logic              i_exe_faulted,
    output loop_stack_t       o_loop_stack,
    output logic              o_restart_valid,
    output restart_t          o_restart,
    output logic              o_loop_restart_valid,
    input  logic              i_parked,
    input  logic              i_wake,
    input  logic              i_wake_pending,
    output logic              o_wake_taken,
    output logic              o_wake_clear,
    output logic              o_loop_park,
    output logic              o_loop_release,
    output logic              o_park_defer,
    output logic              o_replay_parked
);

  typedef logic [1:0] level_t;

  localparam int unsigned WORD_W = $bits(lbuf_word_t);

  // state
  lbuf_idx_t  [LOOP_LEVELS-1:0] start_idx_r;
  logic                         stop_r;
  pc_t                          d_seq_next_r;
  logic                         cfg_hit;

  // Nets from the capture writer and the replay sequencer keep the names of the registers that
  // drive them.
  logic                         cap_valid_r;
  logic                         capturing_r;
  level_t                       cap_root_r;
  lbuf_cnt_t                    del_idx_r;
  ghr_t                         cap_ghr_r;
  ras_ptr_t                     cap_ras_ptr_r;
  pc_t                          cap_ras_top_r;

  logic                         rep_r;
  lbuf_idx_t                    rep_idx_r;
  lbuf_gate_e                   gate_r;
  logic                         gate_hold_r;
  logic                         gate_buf_r;
  logic                         gate_wait_r;
  pc_t                          gate_pc_r;

  // loop buffer
  logic                         ram_en;
  logic                         ram_we;
  lbuf_idx_t                    ram_addr;
  lbuf_word_t                   ram_wdata;
  lbuf_word_t                   ram_rdata;
  logic                         rd_now;
  lbuf_idx_t                    rd_idx;
  logic                         wr_now;

  gsi_ram_sp #(
      .DEPTH(LOOP_BUF_BUNDLES),
      .WIDTH(WORD_W)
  ) u_lbuf (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // presented bundle
  bundle_t cur;
  pc_t     cur_seq_next;
  logic    cur_valid;
  header_t cur_header;
  logic    cur_lbuf;

  always_comb begin
    if (rep_r) begin
      cur              = '0;
      cur.pc           = ram_rdata.entry.pc;
      cur.len          = ram_rdata.entry.len;
      cur.header       = ram_rdata.entry.header;
      cur.slot         = ram_rdata.entry.slot;
      cur.slot_valid   = ram_rdata.entry.slot_valid;
      cur.fault        = FAULT_NONE;
      cur.static_mode  = ram_rdata.static_mode;
      cur.ckpt.ghr     = cap_ghr_r;
      cur.ckpt.ras_ptr = cap_ras_ptr_r;
      cur.ckpt.ras_top = cap_ras_top_r;
      cur_seq_next     = ram_rdata.seq_next;
    end else begin
      cur          = i_d_bundle;
      cur_seq_next = d_seq_next_r;
    end
  end

  assign cur_header = cur.header;

  // Every setup in a capture saw LBUF_EN set when it was cut, so a replayed one counts as buffered.
  assign cur_lbuf   = rep_r || i_d_bundle.lbuf_en;
  assign cur_valid  = (rep_r || i_d_valid) && (gate_r == GATE_NONE) && !stop_r;

  // loop end and fault checks against the live stack
  logic        [LOOP_LEVELS-1:0] match;
  logic        [LOOP_LEVELS-1:0] pops;
  logic        [LOOP_LEVELS-1:0] eligible;
  logic        [LOOP_LEVELS-1:0] ftg_fetch;
  logic        [LOOP_LEVELS-1:0] back_mask;
  logic        [LOOP_LEVELS-1:0] root_mask;
  logic        [LOOP_LEVELS-1:0] capture_mask;
  logic        [LOOP_LEVELS-1:0] overflow_mask;
  logic        [LOOP_LEVELS-1:0] drop_mask;
  logic                          back_any;
  level_t                        back_level;
  level_t                        depth;
  logic                          is_setup;
  logic                          is_xfer;
  loop_slot_t                    setup;
  logic                          loop_fault;
  fault_e                        cur_fault;
  pc_t                           back_target;
  loop_stack_t                   stack;
  loop_stack_t                   stack_after;
  loop_stack_t                   lpred_live;
  loop_stack_t                   lpred_restart;
  loop_stack_t                   lpred_restored;
  logic                          deliver_ok;
  logic                          restart_loop;
  logic                          cfg_drop;
  logic                          drop_capture;

  assign is_setup = (cur_header.ctrl == CTRL_LOOP);
  assign is_xfer  = is_transfer(cur_header.ctrl);
  assign setup    = loop_slot_t'(cur.slot[cur_header.slots_m1]);
  assign back_any = back_mask != '0;

  // The nested buffered levels were captured with the root, so a capture dropped for its content
  // leaves every one of them to one loop restart and then to fetch.
  assign drop_mask = drop_capture ? capture_mask : '0;

  gsi_loop_stack u_stack (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lbuf_en         (i_lbuf_en),
      .i_seq_next        (cur_seq_next),
      .i_header          (cur_header),
      .i_setup           (setup),
      .i_setup_lbuf      (cur_lbuf),
      .i_pred_taken      (cur.pred_taken),
      .o_match           (match),
      .o_pops            (pops),
      .o_back            (back_mask),
      .o_back_level      (back_level),
      .o_back_target     (back_target),
      .o_depth           (depth),
      .o_loop_fault      (loop_fault),
      .o_eligible        (eligible),
      .o_ftg_fetch       (ftg_fetch),
      .i_update          (deliver_ok),
      .i_drop            (drop_mask),
      .i_restart         (restart_loop),
      .i_restart_live    (cfg_drop),
      .o_stack           (stack),
      .o_stack_after     (stack_after),
      .o_lpred_live      (lpred_live),
      .o_lpred_restart   (lpred_restart),
      .i_exe_redirect    (i_exe_redirect),
      .i_exe_valid       (i_exe_valid),
      .i_exe_taken       (i_exe_taken),
      .i_exe_again       (i_exe_again),
      .i_exe_loop_save   (i_exe_loop_save),
      .i_exe_loop_restore(i_exe_loop_restore),
      .i_exe_loop_stack  (i_exe_loop_stack),
      .i_exe_lstack      (i_exe_restart.lstack),
      .i_exe_keep_live   (i_exe_restart.keep_live),
      .i_exe_kind        (i_exe_restart.kind),
      .i_exe_next_lstack (i_exe_next_lstack),
      .i_exe_next_valid  (i_exe_next_valid),
      .i_exe_loop_pop    (i_exe_loop_pop),
      .i_exe_faulted     (i_exe_faulted),
      .o_lpred_restored  (lpred_restored),
      .o_saved           (o_loop_stack)
  );

  assign cur_fault = (cur.fault != FAULT_NONE) ? cur.fault : (loop_fault ? FAULT_LOOP : FAULT_NONE);

  // next bundle after the presented one
  logic in_capture;
  logic overflow;
  logic root_pops;
  logic next_buf;
  lbuf_idx_t next_idx;
  logic fix_needed;
  logic arm_capture;
  logic is_wait;
  pc_t next_pc;

  assign overflow = capturing_r && !rep_r && (del_idx_r >= lbuf_cnt_t'(LOOP_BUF_BUNDLES));

  // An overflow found at a loop end drops the capture there, so that loop-back is not captured.
  assign overflow_mask = overflow ? capture_mask : '0;

  assign in_capture = back_any && cap_valid_r && (back_level >= cap_root_r) && !overflow &&
      !i_cfg_write;
  assign root_pops = cap_valid_r && ((pops & root_mask) != '0);
  assign is_wait = (cur_header.wait_kind != WAIT_NONE);

  // While the root is still in its first iteration, the bundle after an inner replay comes from
  // D, because the buffer holds nothing past the capture point yet.
  always_comb begin
    next_buf = 1'b0;
    next_idx = rep_idx_r + 1'b1;
    if (in_capture) begin
      next_buf = 1'b1;
      next_idx = '0;
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        if (back_mask[level]) next_idx = start_idx_r[level];
      end
    end else if (rep_r && !back_any && !root_pops &&
                 (!capturing_r || (lbuf_cnt_t'(next_idx) < del_idx_r))) begin
      next_buf = 1'b1;
    end
  end

  // The FTG predicts fall-through at the end of a level the loop buffer takes, so a loop-back of
  // such a level without a capture, or one the FTG missed, is fixed from here.
  always_comb begin
    fix_needed  = 1'b0;
    arm_capture = 1'b0;
    if (back_any && !in_capture) begin
      arm_capture = (eligible & back_mask & ~overflow_mask) != '0;
      if (rep_r) begin
        fix_needed = (ftg_fetch & back_mask) == '0;
      end else begin
        fix_needed = (cur.pred_next != back_target);
      end
    end
  end

  assign next_pc = back_any ? back_target : cur_seq_next;

  // delivery
  logic                        deliver;
  lbuf_idx_t [LOOP_LEVELS-1:0] start_idx_after;
  logic                        setup_push;
  logic                        new_capture;
  logic                        inner_setup;
  lbuf_idx_t                   cur_idx;

  assign deliver = i_deliver;
  assign deliver_ok = deliver && (cur_fault == FAULT_NONE);
  assign cur_idx = rep_r ? rep_idx_r : lbuf_idx_t'(del_idx_r);

  assign setup_push = deliver_ok && is_setup;
  assign inner_setup = setup_push && cap_valid_r && (capturing_r || rep_r) && setup.buffered &&
      cur_lbuf;
  assign new_capture = setup_push && setup.buffered && cur_lbuf && !inner_setup;

  // A replay must not deliver dictionary words or regions older than a write, so the capture is
  // dropped and the FTG is parked on the successor instead. A write in the cycle a replay would
  // start turns that loop-back into a loop restart.
  assign cfg_hit = i_cfg_write && ((gate_r == GATE_WAKE) || (gate_r == GATE_FTG));
  assign cfg_drop = cfg_hit && !i_exe_redirect;
  assign restart_loop = (deliver_ok && fix_needed) || cfg_drop;

  // capture dropped by a transfer, an unbuffered setup or overflow in the body
  always_comb begin
    drop_capture = 1'b0;
    if (deliver_ok && capturing_r && !rep_r) begin
      if (is_xfer) drop_capture = 1'b1;
      if (is_setup && !(setup.buffered && cur_lbuf)) drop_capture = 1'b1;
      if (overflow) drop_capture = 1'b1;
    end
  end

  always_comb begin
    start_idx_after = start_idx_r;
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (is_setup && (depth == level_t'(level))) begin
        start_idx_after[level] = inner_setup ? cur_idx + 1'b1 : '0;
      end
    end
  end

  // restart to the FTG
  restart_t loop_restart;

  always_comb begin
    loop_restart               = '0;
    loop_restart.target        = back_target;
    loop_restart.target_second = back_target[PC_W-1:3] + 1'b1;
    loop_restart.target_third  = back_target[PC_W-1:3] + PKT_W'(2);
    loop_restart.park          = is_wait;
    if (cfg_drop) begin
      loop_restart.target        = gate_pc_r;
      loop_restart.target_second = gate_pc_r[PC_W-1:3] + 1'b1;
      loop_restart.target_third  = gate_pc_r[PC_W-1:3] + PKT_W'(2);
      loop_restart.park          = 1'b1;
    end
    loop_restart.keep_live  = 1'b0;
    loop_restart.ckpt       = cur.ckpt;
    loop_restart.ckpt.lpred = lpred_restart;
    if (cfg_drop) begin
      loop_restart.ckpt.ghr     = cap_ghr_r;
      loop_restart.ckpt.ras_ptr = cap_ras_ptr_r;
      loop_restart.ckpt.ras_top = cap_ras_top_r;
    end
    loop_restart.apply    = 1'b0;
    loop_restart.kind     = CTRL_NONE;
    loop_restart.taken    = 1'b0;
    loop_restart.pc       = cur.pc;
    loop_restart.seq_next = cur_seq_next;
    loop_restart.exit_pc  = cur_seq_next - 1'b1;
    loop_restart.lstack   = stack_after;
  end

  always_comb begin
    if (i_exe_redirect) begin
      o_restart            = i_exe_restart;
      o_restart.ckpt.lpred = lpred_restored;
    end else begin
      o_restart = loop_restart;
    end
  end

  assign o_restart_valid      = i_exe_redirect || restart_loop;
  assign o_loop_restart_valid = restart_loop && !i_exe_redirect;

  // wait flags of the loop buffer rows
  logic      [LOOP_BUF_BUNDLES-1:0] wait_at_r;
  logic      [     LOOP_LEVELS-1:0] start_wait;
  logic                             next_wait;
  lbuf_idx_t                        rep_next_idx;

  // Every candidate successor reads its wait flag from a registered index and the loop-end match
  // only picks one of them, which keeps the match off the 64-way read on the way to the wake.
  assign rep_next_idx = rep_idx_r + 1'b1;

  always_comb begin
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      start_wait[level] = wait_at_r[start_idx_r[level]];
    end
    next_wait = wait_at_r[rep_next_idx];
    if (in_capture) begin
      next_wait = wait_at_r[0];
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        if (back_mask[level]) next_wait = start_wait[level];
      end
    end
  end

  // The successor select also reads rows not captured yet, where its result is not used. The flags
  // are reset so that such a read is never unknown.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_at_r <= '0;
    end else if (wr_now) begin
      wait_at_r[ram_addr] <= (ram_wdata.entry.header.wait_kind != WAIT_NONE);
    end
  end

  // capture writer
  gsi_loop_capture u_capture (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg_write    (i_cfg_write),
      .i_d_load       (i_d_load),
      .i_d_load_bundle(i_d_load_bundle),
      .i_d_bundle     (i_d_bundle),
      .i_d_seq_next   (d_seq_next_r),
      .i_deliver      (deliver),
      .i_deliver_ok   (deliver_ok),
      .i_exe_redirect (i_exe_redirect),
      .i_cfg_drop     (cfg_drop),
      .i_restart_loop (restart_loop),
      .i_arm_capture  (arm_capture),
      .i_new_capture  (new_capture),
      .i_drop_capture (drop_capture),
      .i_root_pops    (root_pops),
      .i_is_xfer      (is_xfer),
      .i_depth        (depth),
      .i_pops         (pops),
      .i_back_any     (back_any),
      .i_back_level   (back_level),
      .i_rep          (rep_r),
      .i_rep_idx      (rep_idx_r),
      .i_gate         (gate_r),
      .i_rd_now       (rd_now),
      .i_rd_idx       (rd_idx),
      .o_cap_valid    (cap_valid_r),
      .o_capturing    (capturing_r),
      .o_cap_root     (cap_root_r),
      .o_root_mask    (root_mask),
      .o_capture_mask (capture_mask),
      .o_del_idx      (del_idx_r),
      .o_cap_ghr      (cap_ghr_r),
      .o_cap_ras_ptr  (cap_ras_ptr_r),
      .o_cap_ras_top  (cap_ras_top_r),
      .o_wr_now       (wr_now),
      .o_ram_en       (ram_en),
      .o_ram_we       (ram_we),
      .o_ram_addr     (ram_addr),
      .o_ram_wdata    (ram_wdata)
  );

  // replay sequencer
  logic       rel_now;
  logic       rel_first;
  logic       wake_mine;
  logic       ftg_fell;
  logic       gate_start;
  logic [1:0] pre_rel_r;
  logic       cut_hold;
  logic       decomp_hold;

  gsi_loop_replay u_replay (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_exe_redirect(i_exe_redirect),
      .i_cfg_drop    (cfg_drop),
      .i_deliver_ok  (deliver_ok),
      .i_restart_loop(restart_loop),
      .i_gate_start  (gate_start),
      .i_next_buf    (next_buf),
      .i_next_idx    (next_idx),
      .i_next_wait   (next_wait),
      .i_next_pc     (next_pc),
      .i_rel_now     (rel_now),
      .i_rel_first   (rel_first),
      .i_pre_rel     (pre_rel_r),
      .i_parked      (i_parked),
      .i_ftg_fell    (ftg_fell),
      .i_d_valid     (i_d_valid),
      .i_d_pred_taken(i_d_bundle.pred_taken),
      .i_d_load      (i_d_load),
      .i_x_valid     (i_x_valid),
      .i_x_pred_taken(i_x_pred_taken),
      .i_x_corrected (i_x_corrected),
      .o_rep         (rep_r),
      .o_rep_idx     (rep_idx_r),
      .o_gate        (gate_r),
      .o_gate_hold   (gate_hold_r),
      .o_gate_buf    (gate_buf_r),
      .o_gate_wait   (gate_wait_r),
      .o_gate_pc     (gate_pc_r),
      .o_rd_now      (rd_now),
      .o_rd_idx      (rd_idx),
      .o_cut_hold    (cut_hold),
      .o_decomp_hold (decomp_hold)
  );

  // park and wake of replayed wait bundles
  gsi_loop_wake u_wake (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_exe_redirect(i_exe_redirect),
      .i_cfg_drop    (cfg_drop),
      .i_deliver     (deliver),
      .i_deliver_ok  (deliver_ok),
      .i_restart_loop(restart_loop),
      .i_cur_valid   (cur_valid),
      .i_stop        (stop_r),
      .i_rep         (rep_r),
      .i_is_wait     (is_wait),
      .i_next_buf    (next_buf),
      .i_next_wait   (next_wait),
      .i_in_capture  (in_capture),
      .i_gate        (gate_r),
      .i_gate_buf    (gate_buf_r),
      .i_gate_wait   (gate_wait_r),
      .i_parked      (i_parked),
      .i_wake        (i_wake),
      .i_wake_pending(i_wake_pending),
      .o_gate_start  (gate_start),
      .o_ftg_fell    (ftg_fell),
      .o_wake_mine   (wake_mine),
      .o_rel_now     (rel_now),
      .o_rel_first   (rel_first),
      .o_pre_rel     (pre_rel_r),
      .o_loop_park   (o_loop_park),
      .o_loop_release(o_loop_release),
      .o_park_defer  (o_park_defer)
  );

  // registers
  always_ff @(posedge i_clk) begin
    if (i_d_load) d_seq_next_r <= i_d_load_bundle.pc + PC_W'(i_d_load_bundle.len);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_idx_r <= '0;
      stop_r      <= 1'b0;
    end else begin
      if (i_exe_redirect) begin
        stop_r <= 1'b0;
      end else begin
        if (deliver_ok) start_idx_r <= start_idx_after;
        if (restart_loop && arm_capture && !cfg_drop) begin
          for (int level = 0; level < LOOP_LEVELS; level++) begin
            if (back_mask[level]) start_idx_r[level] <= '0;
          end
        end
        if (restart_loop) begin
          stop_r <= 1'b0;
        end else if (deliver && (cur_fault != FAULT_NONE)) begin
          stop_r <= 1'b1;
        end
      end
    end
  end

  // outputs
  always_comb begin
    o_bundle            = cur;
    o_bundle.fault      = cur_fault;
    o_bundle.ckpt.lpred = rep_r ? lpred_live : cur.ckpt.lpred;
    if (rep_r || in_capture) begin
      o_bundle.pred_next  = next_pc;
      o_bundle.pred_taken = back_any;
    end else if (fix_needed) begin
      o_bundle.pred_next  = back_target;
      o_bundle.pred_taken = 1'b1;
    end
  end

  assign o_valid         = cur_valid;
  assign o_d_ready       = deliver && !rep_r;
  assign o_hold          = rep_r || gate_hold_r;
  assign o_cut_hold      = cut_hold;
  assign o_decomp_hold   = decomp_hold;
  assign o_lstack        = stack;
  assign o_wake_taken    = wake_mine;
  assign o_wake_clear    = rel_now && i_wake_pending && !i_exe_redirect;
  assign o_replay_parked = (gate_r == GATE_WAKE);

  logic unused_fields;
  assign unused_fields = ^{cur_header.decode, cur_header.hint, cur_header.cmask, setup.rsvd};

  // assertions
`ifndef SYNTHESIS
  // verilog_format: off
  pc_t ftg_expect;

  // the FTG's view: levels the loop buffer takes act as count one
  always_comb begin
    logic active;
    active     = 1'b1;
    ftg_expect = cur_seq_next;
    for (int level = LOOP_LEVELS - 1; level >= 0; level--) begin
      if (stack[level].valid && active) begin
        if (!match[level]) begin
          active = 1'b0;
        end else if ((stack[level].count != LOOP_COUNT_W'(1)) && ftg_fetch[level]) begin
          ftg_expect = stack[level].start;
          active     = 1'b0;
        end
      end
    end
  end

  a_ftg_agrees : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deliver_ok && !rep_r && (match != '0) && !fix_needed && !is_wait) |->
      (i_d_bundle.pred_next == ftg_expect))
    else $error("gsi_loop: FTG predicted %h at the loop end of %h, loop stack gives %h",
                {i_d_bundle.pred_next, 1'b0}, {cur.pc, 1'b0}, {ftg_expect, 1'b0});

  // The last read is kept in flops rather than taken with $past, so that the check sees the
  // enable the RAM took even where a testbench moves ready in the time step of the edge.
  logic read_before_r;
  lbuf_idx_t read_row_r;

  always_ff @(posedge i_clk) begin
    read_before_r <= ram_en && !ram_we;
    read_row_r    <= ram_addr;
  end

  a_replay_read_before : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rep_r && cur_valid) |-> (read_before_r && (read_row_r == rep_idx_r)));

  a_next_wait_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_wait == wait_at_r[next_idx]);

  a_deliver_presented : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deliver |-> cur_valid);

  a_root_in_stack : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid_r |-> ((root_mask & {stack[2].valid, stack[1].valid, stack[0].valid}) != '0));

  a_replay_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rep_r |-> !$isunknown(ram_rdata.entry.header));

  a_replayed_setup_buffered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deliver_ok && rep_r && is_setup) |-> setup.buffered);

  a_fetch_setup_drops_capture : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deliver_ok && !rep_r && capturing_r && is_setup && !i_d_bundle.lbuf_en &&
     !i_exe_redirect) |=> !capturing_r);
  // verilog_format: on
`endif

endmodule
