// Loop control and loop buffer
// We keep the three-level loop stack at delivery and update it for every bundle decode accepts.
// The first iteration of a buffered loop is written into the loop buffer as its bundles enter D,
// and from its first loop-back the replay sequencer reads the buffer one cycle ahead of delivery
// while the front end holds with the fall-through bundle in D. A loop-back that the front end did
// not predict restarts the FTG from D at the loop start.
module gsi_loop
  import gsi_pkg::*;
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

  localparam int unsigned IDX_W = $clog2(LOOP_BUF_BUNDLES);
  localparam int unsigned CNT_W = IDX_W + 1;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [1:0] level_t;

  // loop buffer word
  typedef struct packed {
    lbuf_entry_t entry;
    pc_t         seq_next;
    logic        static_mode;
  } lbuf_word_t;

  localparam int unsigned WORD_W = $bits(lbuf_word_t);

  // wake wait after a wait bundle whose successor is replayed or follows a replay
  typedef enum logic [2:0] {
    GATE_NONE = 3'd0,
    GATE_WAKE = 3'd1,
    GATE_FTG  = 3'd2,
    GATE_REL1 = 3'd3,
    GATE_REL2 = 3'd4
  } gate_e;

  // state
  idx_t       [LOOP_LEVELS-1:0] start_idx_r;
  logic                         stop_r;
  pc_t                          d_seq_next_r;

  logic                         cap_valid_r;
  logic                         capturing_r;
  level_t                       cap_root_r;
  cnt_t                         wr_idx_r;
  cnt_t                         del_idx_r;
  logic                         pend_r;
  idx_t                         pend_idx_r;
  ghr_t                         cap_ghr_r;
  ras_ptr_t                     cap_ras_ptr_r;
  pc_t                          cap_ras_top_r;

  logic                         rep_r;
  idx_t                         rep_idx_r;
  gate_e                        gate_r;
  logic                         gate_hold_r;
  logic                         gate_buf_r;
  idx_t                         gate_idx_r;
  pc_t                          gate_pc_r;
  logic                         parked_prev_r;
  logic                         cfg_hit;

  // loop buffer
  logic                         ram_en;
  logic                         ram_we;
  idx_t                         ram_addr;
  lbuf_word_t                   ram_wdata;
  lbuf_word_t                   ram_rdata;
  logic                         rd_now;
  idx_t                         rd_idx;
  logic                         wr_now;
  logic                         hold_read;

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

  always_comb begin
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      root_mask[level]    = (cap_root_r == level_t'(level));
      capture_mask[level] = (level_t'(level) >= cap_root_r);
    end
  end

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
  idx_t next_idx;
  logic fix_needed;
  logic arm_capture;
  logic is_wait;
  pc_t  next_pc;

  assign overflow = capturing_r && !rep_r && (del_idx_r >= cnt_t'(LOOP_BUF_BUNDLES));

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
                 (!capturing_r || (cnt_t'(next_idx) < del_idx_r))) begin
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
  logic                   deliver;
  idx_t [LOOP_LEVELS-1:0] start_idx_after;
  logic                   setup_push;
  logic                   new_capture;
  logic                   inner_setup;
  idx_t                   cur_idx;

  assign deliver = i_deliver;
  assign deliver_ok = deliver && (cur_fault == FAULT_NONE);
  assign cur_idx = rep_r ? rep_idx_r : idx_t'(del_idx_r);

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

  // replay sequencer and capture writes
  logic                              rel_now;
  logic                              wake_mine;
  logic                              ftg_fell;
  logic                              gate_read;
  lbuf_word_t                        load_word;
  lbuf_word_t                        pend_word;
  logic                              load_write;
  logic                              capturing_now;
  logic                              root_done;
  cnt_t                              wr_base;
  logic                              gate_start;

  // A replayed wait bundle parks the replay one cycle after the bundle before it is first
  // presented, which is when a fetched one would be in X and park the FTG. From then on the wake
  // and the FTG's latched wake are ours, and the successor follows three cycles after the release.
  logic       [LOOP_BUF_BUNDLES-1:0] wait_at_r;
  logic                              shown_before_r;
  logic                              wait_window;
  logic       [                 1:0] pre_rel_r;
  logic                              gate_wait_r;
  logic                              gate_next_wait;
  logic                              gate_ahead;
  logic                              second_window;
  logic       [                 1:0] next_rel_r;
  logic                              rel_first;
  logic                              rel_second;
  logic       [     LOOP_LEVELS-1:0] start_wait;
  logic                              next_wait;
  idx_t                              rep_next_idx;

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

  assign ftg_fell = parked_prev_r && !i_parked;

  // A fetched wait bundle in D that still holds the FTG parked is older than the replayed one
  // after it, so the wake goes to the FTG first. Once the FTG has left that park, a park it takes
  // again is the deferred one of the fall-through, which is younger than the replayed one.
  logic ftg_first;
  logic ftg_freed_r;

  assign ftg_first = is_wait && !rep_r && i_parked && !ftg_freed_r;
  assign wait_window = (gate_r == GATE_NONE) && !stop_r &&
      ((rep_r && is_wait) || (shown_before_r && next_buf && next_wait && !ftg_first));

  // Two replayed wait bundles in a row can both be parked, because the second one's park begins
  // one cycle after the first is presented. Once the first is released, the next wake belongs to
  // the second, while the first still waits for decode or passes through the release gate.
  assign gate_next_wait = gate_buf_r && gate_wait_r &&
      ((gate_r == GATE_REL1) || (gate_r == GATE_REL2) || (gate_r == GATE_FTG));
  assign gate_ahead = gate_next_wait && !((gate_r == GATE_FTG) && i_parked);
  assign second_window = (gate_r == GATE_NONE) && !stop_r && rep_r && is_wait &&
      (pre_rel_r != 2'd0) && shown_before_r && next_buf && next_wait;

  // The same windows as above, with the loop-end match of the successor joined last, because the
  // wake goes on to the FTG's park and its offer of a block.
  logic gate_open;
  logic cur_open;
  logic next_open;

  assign gate_open = (gate_r == GATE_WAKE) || (gate_ahead && (pre_rel_r == 2'd0));
  assign cur_open = rep_r && is_wait && (pre_rel_r == 2'd0);
  assign next_open = shown_before_r &&
      ((pre_rel_r == 2'd0) ? !ftg_first : (rep_r && is_wait && (next_rel_r == 2'd0)));
  assign wake_mine = !cfg_drop && (gate_open ||
      ((gate_r == GATE_NONE) && !stop_r && (cur_open || (next_open && next_buf && next_wait))));
  assign rel_now = wake_mine && (i_wake || i_wake_pending);
  assign rel_second = rel_now && second_window;
  assign rel_first = rel_now && !second_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect || deliver) begin
      shown_before_r <= 1'b0;
    end else if (cur_valid) begin
      shown_before_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect || deliver) begin
      ftg_freed_r <= 1'b0;
    end else if (cur_valid && !rep_r && !i_parked) begin
      ftg_freed_r <= 1'b1;
    end
  end

  // The release of the second wait bundle moves to the first place when the first is delivered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect) begin
      pre_rel_r <= 2'd0;
    end else if (deliver && is_wait && rep_r) begin
      if (rel_second) begin
        pre_rel_r <= 2'd1;
      end else begin
        pre_rel_r <= (next_rel_r != 2'd0) ? 2'd2 : 2'd0;
      end
    end else if (!(rep_r || wait_window || gate_next_wait)) begin
      pre_rel_r <= 2'd0;
    end else if (rel_first) begin
      pre_rel_r <= 2'd1;
    end else if (pre_rel_r != 2'd0) begin
      pre_rel_r <= 2'd2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect || deliver || !second_window) begin
      next_rel_r <= 2'd0;
    end else if (rel_second) begin
      next_rel_r <= 2'd1;
    end else if (next_rel_r != 2'd0) begin
      next_rel_r <= 2'd2;
    end
  end

  // Every replayed wait bundle joins the FTG's record of parks, so that a redirect that drops it
  // after its release gives the wake back. A park released before its wait bundle is delivered
  // joins at the release, because a redirect can drop the bundle before it is delivered. In a
  // redirect cycle a wake is still ours, which is the wake taken first, and the FTG gives it back.
  logic early_rel;

  assign early_rel = rel_now && (gate_r != GATE_WAKE) &&
      !(deliver && is_wait && rep_r && !rel_second);
  assign o_loop_park = early_rel || (deliver_ok && rep_r && is_wait && (pre_rel_r == 2'd0));
  assign o_loop_release = rel_now;

  // A wait bundle that parks the FTG from X while a replay runs, or while the bundle in D will
  // start one, is the fall-through of that replay, and its park waits until it is presented.
  assign o_park_defer = rep_r || (cur_valid && !rep_r && in_capture) ||
      ((gate_r != GATE_NONE) && gate_buf_r);

  // The successor select also reads rows not captured yet, where its result is not used. The flags
  // are reset so that such a read is never unknown.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_at_r <= '0;
    end else if (wr_now) begin
      wait_at_r[ram_addr] <= (ram_wdata.entry.header.wait_kind != WAIT_NONE);
    end
  end

  assign gate_read = (gate_r == GATE_REL2) && gate_buf_r;

  // A fetched wait bundle whose park was released a while ago needs no gate.
  assign gate_start = deliver_ok && !restart_loop && is_wait &&
      ((rep_r && (pre_rel_r != 2'd2)) || (!rep_r && next_buf && (i_parked || ftg_fell)));

  // The fetch side and the FTG hold while the replay runs. The aligner and the X register are
  // released in the last replay cycle, so the fall-through can reach D and the bundle after it is
  // cut exactly one cycle before the fall-through is presented. When the replay starts, the bundle
  // after the fall-through is kept out of X, because a correction it raises in X must come after
  // the replay.
  logic rep_last;
  logic gate_last;
  logic release_cut;
  logic taken_next;
  logic corrected_next;
  logic d_corrected_r;
  logic late_hold_r;
  logic cut_hold;
  logic decomp_hold;

  assign rep_last = rep_r && deliver_ok && !next_buf && !gate_start && !restart_loop;
  assign gate_last = (gate_r == GATE_REL2) && !gate_buf_r;
  assign release_cut = rep_last || (gate_hold_r && gate_last);
  assign taken_next = i_d_valid ? i_d_bundle.pred_taken : (i_x_valid && i_x_pred_taken);
  assign decomp_hold = (rep_r && !rep_last) || (gate_hold_r && !gate_last);

  // A fall-through that raised its correction while the loop end waited in D already has its
  // successor fetched. We hold the cut for one more cycle, so the successor is still cut three
  // cycles after the fall-through's virtual cut, as after any correction. A fall-through still in
  // X here was cut when the replay started, and the replay holds its correction back anyway.
  assign corrected_next = i_d_valid && d_corrected_r;
  assign cut_hold = decomp_hold || (release_cut && (taken_next || corrected_next)) || late_hold_r ||
      (rd_now && !rep_r && i_x_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect) begin
      late_hold_r <= 1'b0;
    end else begin
      late_hold_r <= release_cut && corrected_next;
    end
  end

  // correction mark of the bundle in D
  always_ff @(posedge i_clk) begin
    if (i_d_load) d_corrected_r <= i_x_corrected;
  end

  // read one cycle ahead of delivery
  always_comb begin
    rd_now = 1'b0;
    rd_idx = next_idx;
    if (i_exe_redirect) begin
      rd_now = 1'b0;
    end else if (gate_read) begin
      rd_now = 1'b1;
      rd_idx = gate_idx_r;
    end else if (deliver_ok && next_buf && !gate_start && !restart_loop) begin
      rd_now = 1'b1;
    end
  end

  // A bundle is written as it enters D. The bundle entering D in the cycle that starts a replay is
  // written later from D, in the first cycle the buffer is not read.
  assign root_done     = deliver_ok && capturing_r && (((pops & root_mask) != '0) ||
      (back_any && (back_level == cap_root_r)));
  assign capturing_now = (capturing_r && !root_done && !drop_capture) || new_capture;
  assign wr_base = new_capture ? '0 : wr_idx_r;
  assign load_write    = i_d_load && capturing_now && !i_exe_redirect && !restart_loop &&
      (wr_base < cnt_t'(LOOP_BUF_BUNDLES));

  always_comb begin
    load_word                  = '0;
    load_word.entry.pc         = i_d_load_bundle.pc;
    load_word.entry.len        = i_d_load_bundle.len;
    load_word.entry.header     = i_d_load_bundle.header;
    load_word.entry.slot       = i_d_load_bundle.slot;
    load_word.entry.slot_valid = i_d_load_bundle.slot_valid;
    load_word.seq_next         = i_d_load_bundle.pc + PC_W'(i_d_load_bundle.len);
    load_word.static_mode      = i_d_load_bundle.static_mode;
    pend_word                  = '0;
    pend_word.entry.pc         = i_d_bundle.pc;
    pend_word.entry.len        = i_d_bundle.len;
    pend_word.entry.header     = i_d_bundle.header;
    pend_word.entry.slot       = i_d_bundle.slot;
    pend_word.entry.slot_valid = i_d_bundle.slot_valid;
    pend_word.seq_next         = d_seq_next_r;
    pend_word.static_mode      = i_d_bundle.static_mode;
  end

  // A macro may drive its output on a write as well, so the deferred write waits until the
  // replayed bundle on the output has been taken.
  assign wr_now = !rd_now && (load_write || (pend_r && cap_valid_r && (!rep_r || deliver)));

  // The macro's read data is not kept over a cycle without a read, so a replayed bundle that decode
  // has not taken yet is read again from its own row.
  assign hold_read = rep_r && !deliver;

  always_comb begin
    ram_en    = rd_now || wr_now || hold_read;
    ram_we    = !rd_now && wr_now;
    ram_addr  = rd_idx;
    ram_wdata = load_word;
    if (!rd_now) begin
      if (load_write) begin
        ram_addr  = idx_t'(wr_base);
        ram_wdata = load_word;
      end else if (hold_read) begin
        ram_addr = rep_idx_r;
      end else begin
        ram_addr  = pend_idx_r;
        ram_wdata = pend_word;
      end
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (i_d_load) d_seq_next_r <= i_d_load_bundle.pc + PC_W'(i_d_load_bundle.len);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_idx_r   <= '0;
      stop_r        <= 1'b0;
      parked_prev_r <= 1'b0;
    end else begin
      parked_prev_r <= i_parked;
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

  // capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
      capturing_r <= 1'b0;
      cap_root_r  <= '0;
      wr_idx_r    <= '0;
      del_idx_r   <= '0;
      pend_r      <= 1'b0;
      pend_idx_r  <= '0;
    end else if (i_exe_redirect || cfg_drop) begin
      cap_valid_r <= 1'b0;
      capturing_r <= 1'b0;
      pend_r      <= 1'b0;
    end else begin
      if (load_write) wr_idx_r <= wr_base + 1'b1;
      if (wr_now && !load_write) pend_r <= 1'b0;
      if (load_write && rd_now) begin
        pend_r     <= 1'b1;
        pend_idx_r <= idx_t'(wr_base);
      end
      if (deliver_ok && capturing_r && !rep_r) del_idx_r <= del_idx_r + 1'b1;

      if (restart_loop && !cfg_drop) begin
        cap_valid_r <= arm_capture;
        capturing_r <= arm_capture;
        cap_root_r  <= back_level;
        wr_idx_r    <= '0;
        del_idx_r   <= '0;
        pend_r      <= 1'b0;
      end else if (new_capture) begin
        cap_valid_r <= 1'b1;
        capturing_r <= 1'b1;
        cap_root_r  <= depth;
        wr_idx_r    <= cnt_t'(load_write);
        del_idx_r   <= '0;
        pend_r      <= 1'b0;
      end else if (drop_capture || (deliver_ok && root_pops) ||
                   (i_cfg_write && !rep_r && (gate_r == GATE_NONE))) begin
        cap_valid_r <= 1'b0;
        capturing_r <= 1'b0;
        pend_r      <= 1'b0;
      end else if (root_done) begin
        capturing_r <= 1'b0;
      end else if (deliver_ok && is_xfer && cap_valid_r) begin
        cap_valid_r <= 1'b0;
        capturing_r <= 1'b0;
        pend_r      <= 1'b0;
      end
    end
  end

  // ghr and return stack of the captured body, which holds no transfer
  always_ff @(posedge i_clk) begin
    if (load_write && (wr_idx_r == '0)) begin
      cap_ghr_r     <= i_d_load_bundle.ckpt.ghr;
      cap_ras_ptr_r <= i_d_load_bundle.ckpt.ras_ptr;
      cap_ras_top_r <= i_d_load_bundle.ckpt.ras_top;
    end
  end

  // replay and wake gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_r       <= 1'b0;
      rep_idx_r   <= '0;
      gate_r      <= GATE_NONE;
      gate_hold_r <= 1'b0;
      gate_buf_r  <= 1'b0;
      gate_idx_r  <= '0;
      gate_wait_r <= 1'b0;
      gate_pc_r   <= '0;
    end else if (i_exe_redirect || cfg_drop) begin
      rep_r       <= 1'b0;
      gate_r      <= GATE_NONE;
      gate_hold_r <= 1'b0;
      gate_buf_r  <= 1'b0;
    end else begin
      if (rd_now) rep_idx_r <= rd_idx;
      case (gate_r)
        GATE_NONE: begin
          if (deliver_ok && !restart_loop) begin
            if (gate_start) begin
              rep_r       <= 1'b0;
              gate_hold_r <= rep_r;
              gate_buf_r  <= next_buf;
              gate_idx_r  <= next_idx;
              gate_wait_r <= next_wait;
              gate_pc_r   <= next_pc;
              // The FTG parks on a fetched wait bundle and takes the wake itself.
              if (rep_r && rel_first) begin
                gate_r <= GATE_REL1;
              end else if (rep_r) begin
                gate_r <= (pre_rel_r == 2'd1) ? GATE_REL2 : GATE_WAKE;
              end else if (i_parked) begin
                gate_r <= GATE_FTG;
              end else begin
                gate_r <= GATE_REL2;
              end
            end else begin
              rep_r <= next_buf;
            end
          end else if (deliver_ok && restart_loop) begin
            rep_r <= 1'b0;
          end
        end
        GATE_WAKE: if (rel_now) gate_r <= GATE_REL1;
        GATE_FTG:  if (ftg_fell) gate_r <= GATE_REL2;
        GATE_REL1: gate_r <= GATE_REL2;
        GATE_REL2: begin
          gate_r      <= GATE_NONE;
          rep_r       <= gate_buf_r;
          gate_hold_r <= 1'b0;
        end
        default:   gate_r <= GATE_NONE;
      endcase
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
  assign unused_fields = ^{i_d_load_bundle.fault, i_d_load_bundle.pred_next,
                           i_d_load_bundle.pred_taken, i_d_load_bundle.btb_hit,
                           i_d_load_bundle.btb_way, i_d_load_bundle.ckpt.lpred,
                           i_d_load_bundle.lbuf_en,
                           cur_header.decode, cur_header.hint, cur_header.cmask, setup.rsvd};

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

  a_no_read_and_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rd_now && wr_now));

  a_hold_read_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_read |-> !(rd_now || wr_now));

  // The last read is kept in flops rather than taken with $past, so that the check sees the
  // enable the RAM took even where a testbench moves ready in the time step of the edge.
  logic read_before_r;
  idx_t read_row_r;

  always_ff @(posedge i_clk) begin
    read_before_r <= ram_en && !ram_we;
    read_row_r    <= ram_addr;
  end

  a_replay_read_before : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rep_r && cur_valid) |-> (read_before_r && (read_row_r == rep_idx_r)));

  a_next_wait_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_wait == wait_at_r[next_idx]);

  a_one_pending_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pend_r && load_write));

  a_deliver_presented : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deliver |-> cur_valid);

  a_replay_holds_decomp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decomp_hold |-> !i_d_load);

  a_capture_in_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capturing_r |-> (del_idx_r <= cnt_t'(LOOP_BUF_BUNDLES)));

  a_root_in_stack : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid_r |-> ((root_mask & {stack[2].valid, stack[1].valid, stack[0].valid}) != '0));

  a_replay_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rep_r |-> !$isunknown(ram_rdata.entry.header));

  a_replayed_setup_buffered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deliver_ok && rep_r && is_setup) |-> setup.buffered);

  a_fetch_setup_drops_capture : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deliver_ok && !rep_r && capturing_r && is_setup && !i_d_bundle.lbuf_en &&
     !i_exe_redirect) |=> !capturing_r);

  a_wake_gate_leaves : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((gate_r == GATE_WAKE) && (i_wake || i_wake_pending)) |-> ##[1:3] (gate_r == GATE_NONE));

  a_ftg_gate_leaves : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((gate_r == GATE_FTG) && ftg_fell) |-> ##[1:2] (gate_r == GATE_NONE));

  // two parks at once: the older one is released first, and no release is lost before delivery
  a_second_release_behind_first : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (next_rel_r != 2'd0) |-> (pre_rel_r != 2'd0));

  a_wake_gate_unreleased : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (gate_r == GATE_WAKE) |-> ((pre_rel_r == 2'd0) && (next_rel_r == 2'd0)));

  a_release_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((pre_rel_r != 2'd0) && !i_exe_redirect && !cfg_drop && !(deliver && is_wait && rep_r) &&
     !restart_loop && !stop_r) |=> (pre_rel_r != 2'd0));
  // verilog_format: on
`endif

endmodule
