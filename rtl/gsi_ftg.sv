// Fetch target generator
// The T register holds the next 32-byte fetch block, chosen from an execute restart, a front-end
// restart, the predicted target or the block after the previous one. The BTB, gshare and loop
// predictor are read with the block in T and their taken candidates are registered as it leaves T.
// In the next cycle the first taken exit is resolved, the sequential block that entered T meanwhile
// is killed and the target is loaded instead. Every block carries the predictor state before it,
// and a restart restores that state and applies the restarting bundle's own effect.
module gsi_ftg
  import gsi_pkg::*;
  import gsi_lpred_pkg::*;
#(
    parameter bit                 XIP_EN         = 1'b1,
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000,
    parameter int unsigned        BTB_BANK_SETS  = BTB_SETS
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  region_cfg_t [REGIONS-1:0] i_region_cfg,
    input  logic                      i_static_all,
    input  logic                      i_exe_restart_valid,
    input  restart_t                  i_exe_restart,
    input  logic                      i_exe_redirect,
    input  logic                      i_resolve_valid,
    input  restart_t                  i_resolve,
    input  logic                      i_fix_restart_valid,
    input  restart_t                  i_fix_restart,
    input  logic                      i_train_valid,
    input  train_t                    i_train,
    input  logic                      i_btb_inval_valid,
    input  pkt_addr_t                 i_btb_inval_pkt,
    input  logic                      i_btb_inval_way,
    input  logic                      i_oldest_valid,
    input  pred_ckpt_t                i_oldest_ckpt,
    input  logic                      i_hold,
    input  logic                      i_x_move,
    input  raw_bundle_t               i_x_bundle,
    input  pc_t                       i_x_seq_next,
    output loop_stack_t               o_x_lpred,
    input  logic                      i_wake,
    input  logic                      i_wake_clear,
    output logic                      o_wake_pending,
    input  logic                      i_wait_resolved,
    input  logic                      i_wait_dropped,
    input  logic                      i_loop_park,
    input  logic                      i_loop_release,
    input  logic                      i_park_defer,
    input  logic                      i_limit_hold,
    output logic                      o_held,
    output logic                      o_parked,
    output logic                      o_park_deferred,
    output logic                      o_t_valid,
    output logic                      o_t_loaded,
    output block_t                    o_t_block,
    output logic                      o_t_kill,
    input  logic                      i_t_ready,
    output logic                      o_pred_valid,
    output block_pred_t               o_pred
);

  // effect of one transfer on the predictor state
  function automatic pred_ckpt_t apply_effect(pred_ckpt_t state, ctrl_kind_e kind, logic taken,
                                              logic [3:0] exit_low, pc_t seq_next, pc_t below_top);
    pred_ckpt_t next;
    next = state;
    case (kind)
      CTRL_BRANCH: begin
        if (taken) next.ghr = {state.ghr[GHR_W-2:0], ^exit_low};
      end
      CTRL_CALL: begin
        next.ras_ptr = state.ras_ptr + 1'b1;
        next.ras_top = seq_next;
      end
      CTRL_RETURN: begin
        next.ras_ptr = state.ras_ptr - 1'b1;
        next.ras_top = below_top;
      end
      default: ;
    endcase
    return next;
  endfunction

  // T register and control state
  logic        t_valid_r;
  pkt_addr_t   t_pkt_r;
  pkt_addr_t   t_second_r;
  pkt_addr_t   t_third_r;
  parcel_idx_t t_entry_r;
  pred_ckpt_t  t_ckpt_r;
  logic        started_r;
  logic        pred_valid_r;

  logic        t_valid_nxt;
  pkt_addr_t   t_pkt_nxt;
  pkt_addr_t   t_second_nxt;
  pkt_addr_t   t_third_nxt;
  parcel_idx_t t_entry_nxt;
  pred_ckpt_t  t_ckpt_nxt;

  // park and wake
  logic        parked;
  logic        wake_now;
  logic        deferring;
  logic        release_park;

  // The loop buffer replays with the fetch side stopped, so no block is looked up or offered.
  assign o_t_valid       = t_valid_r && (!parked || (wake_now && !deferring)) && !i_hold;
  assign o_t_loaded      = t_valid_r && !i_hold;
  assign o_pred_valid    = pred_valid_r;
  assign o_held          = !started_r || parked;
  assign o_parked        = parked;
  assign o_park_deferred = deferring;

  // restart select
  logic     restart_valid;
  restart_t restart;
  logic     accept;

  // Nothing runs before the first execute restart, so a front-end restart then is ignored.
  assign restart_valid = i_exe_restart_valid || (i_fix_restart_valid && started_r);
  assign restart       = i_exe_restart_valid ? i_exe_restart : i_fix_restart;
  assign accept        = o_t_valid && i_t_ready && !o_t_kill && !restart_valid;

  // lookup of the T block
  pkt_attr_t   [1:0]                          t_attr;
  pkt_addr_t                                  first_pkt;
  pkt_addr_t                                  second_pkt;
  logic        [1:0][      BTB_WAYS-1:0]      btb_hit;
  parcel_idx_t [1:0][      BTB_WAYS-1:0]      btb_exit;
  ctrl_kind_e  [1:0][      BTB_WAYS-1:0]      btb_kind;
  pc_t         [1:0][      BTB_WAYS-1:0]      btb_target;
  logic        [1:0][      BTB_WAYS-1:0]      btb_two;
  pkt_attr_t                                  before_attr;
  logic        [1:0]                          static_first;
  logic        [1:0]                          static_before;
  logic        [1:0][         GHR_W-4:0]      gshare_row;
  logic        [1:0][PACKET_PARCELS-1:0][1:0] gshare_ctr;

  assign first_pkt  = t_pkt_r;
  assign second_pkt = t_second_r;

  gsi_btb #(
      .SETS(BTB_BANK_SETS)
  ) u_btb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_first_pkt  (first_pkt),
      .i_second_pkt (second_pkt),
      .o_hit        (btb_hit),
      .o_exit       (btb_exit),
      .o_kind       (btb_kind),
      .o_target     (btb_target),
      .o_two_packets(btb_two),
      .i_train_valid(i_train_valid),
      .i_train      (i_train),
      .i_inval_valid(i_btb_inval_valid),
      .i_inval_pkt  (i_btb_inval_pkt),
      .i_inval_way  (i_btb_inval_way)
  );

  assign gshare_row[0] = first_pkt[GHR_W-4:0] ^ t_ckpt_r.ghr[GHR_W-1:3];
  assign gshare_row[1] = second_pkt[GHR_W-4:0] ^ t_ckpt_r.ghr[GHR_W-1:3];

  gsi_gshare u_gshare (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_row        (gshare_row),
      .o_row        (gshare_ctr),
      .i_train_valid(i_train_valid),
      .i_train      (i_train)
  );

  // candidates at or after the entry parcel
  // The counter MSBs are permuted by the low history bits beside the BTB read, so the BTB exit
  // parcel selects its counter without an XOR.
  logic [PACKET_PARCELS-1:0]                     entry_mask;
  logic [               1:0][PACKET_PARCELS-1:0] ctr_taken;
  logic [               1:0][      BTB_WAYS-1:0] cand_taken;
  logic [               1:0]                     packet_way;
  logic [               1:0][      BTB_WAYS-1:0] cand_first;
  pc_t  [               1:0][      BTB_WAYS-1:0] cand_target;

  assign entry_mask = {PACKET_PARCELS{1'b1}} << t_entry_r;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < PACKET_PARCELS; i++) begin
        ctr_taken[p][i] = gshare_ctr[p][parcel_idx_t'(i)^t_ckpt_r.ghr[2:0]][1];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        cand_taken[p][w] = btb_hit[p][w] && is_transfer(btb_kind[p][w]) &&
            ((p == 1) || entry_mask[btb_exit[p][w]]) &&
            !(btb_two[p][w] ? static_before[p] : static_first[p]) &&
            ((btb_kind[p][w] != CTRL_BRANCH) || ctr_taken[p][btb_exit[p][w]]);
        cand_target[p][w] = (btb_kind[p][w] == CTRL_RETURN) ? t_ckpt_r.ras_top : btb_target[p][w];
      end
      packet_way[p] = cand_taken[p][1] && (!cand_taken[p][0] || (btb_exit[p][1] < btb_exit[p][0]));
    end
  end

  // first taken candidate, one-hot
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      cand_first[p][0] = cand_taken[p][0] && !packet_way[p];
      cand_first[p][1] = packet_way[p];
    end
    if (|cand_taken[0]) begin
      cand_first[1] = '0;
    end
  end

  // registered candidates
  // The lookup stops at the first taken candidate. Its exit, the prediction and the state after the
  // block are resolved from these registers in the next cycle, beside o_t_kill.
  logic        [1:0][BTB_WAYS-1:0] cand_first_r;
  parcel_idx_t [1:0][BTB_WAYS-1:0] cand_exit_r;
  ctrl_kind_e  [1:0][BTB_WAYS-1:0] cand_kind_r;
  pc_t         [1:0][BTB_WAYS-1:0] cand_target_r;
  pkt_addr_t   [2:0]               look_pkt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_first_r <= '0;
    end else begin
      cand_first_r <= cand_first;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_exit_r   <= btb_exit;
    cand_kind_r   <= btb_kind;
    cand_target_r <= cand_target;
    look_pkt_r[0] <= t_pkt_r;
    look_pkt_r[1] <= t_second_r;
    look_pkt_r[2] <= t_third_r;
  end

  // first taken BTB exit
  logic              btb_taken_valid;
  logic              btb_taken_second;
  parcel_idx_t       btb_taken_exit;
  logic        [2:0] btb_taken_kind;
  pc_t               btb_taken_target;

  always_comb begin
    btb_taken_exit   = '0;
    btb_taken_kind   = '0;
    btb_taken_target = '0;
    for (int p = 0; p < 2; p++) begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        btb_taken_exit   = btb_taken_exit | ({3{cand_first_r[p][w]}} & cand_exit_r[p][w]);
        btb_taken_kind   = btb_taken_kind | ({3{cand_first_r[p][w]}} & cand_kind_r[p][w]);
        btb_taken_target = btb_taken_target | ({PC_W{cand_first_r[p][w]}} & cand_target_r[p][w]);
      end
    end
  end

  assign btb_taken_valid  = |cand_first_r;
  assign btb_taken_second = |cand_first_r[1];

  // loop-end prediction
  logic        loop_exit_valid;
  logic        loop_wins;
  logic        loop_second;
  parcel_idx_t loop_exit;
  pc_t         loop_target;
  loop_stack_t loop_after;
  loop_stack_t loop_seq_after;

  gsi_lpred u_lpred (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_lpred            (t_ckpt_r.lpred),
      .i_first_pkt        (t_pkt_r),
      .i_second_pkt       (t_second_r),
      .i_third_pkt        (t_third_r),
      .i_entry            (t_entry_r),
      .o_seq_after        (loop_seq_after),
      .i_btb_valid        (btb_taken_valid),
      .i_btb_pos          ({btb_taken_second, btb_taken_exit}),
      .o_exit_valid       (loop_exit_valid),
      .o_loop_wins        (loop_wins),
      .o_exit_second      (loop_second),
      .o_exit_parcel      (loop_exit),
      .o_target           (loop_target),
      .o_after            (loop_after),
      .i_exe_restart_valid(i_exe_restart_valid),
      .i_exe_lpred        (i_exe_restart.ckpt.lpred),
      .i_x_move           (i_x_move),
      .i_x_bundle         (i_x_bundle),
      .i_x_seq_next       (i_x_seq_next),
      .o_x_lpred          (o_x_lpred)
  );

  // first taken exit
  logic              look_exit_valid;
  logic              look_second;
  logic              look_way;
  parcel_idx_t       look_exit;
  ctrl_kind_e        look_kind;
  pc_t               look_target;
  pkt_addr_t         look_pkt;
  logic        [3:0] look_exit_low;
  pc_t               look_seq_next;
  pc_t               look_below_top;
  pred_ckpt_t        look_state;

  // The kill only needs to know that some exit is taken, so the choice between the loop and the
  // BTB stays on the target and state paths.
  assign look_exit_valid = btb_taken_valid || loop_exit_valid;
  assign o_t_kill = pred_valid_r && look_exit_valid;
  assign look_second = loop_wins ? loop_second : btb_taken_second;
  assign look_exit = loop_wins ? loop_exit : btb_taken_exit;
  assign look_kind = loop_wins ? CTRL_NONE : ctrl_kind_e'(btb_taken_kind);
  assign look_target = loop_wins ? loop_target : btb_taken_target;
  assign look_way = !loop_wins && (cand_first_r[0][1] || cand_first_r[1][1]);
  assign look_pkt = look_second ? look_pkt_r[1] : look_pkt_r[0];
  assign look_exit_low = {look_pkt[0], look_exit};

  // The address after the exit parcel comes from the registered packets to keep an adder off the
  // kill path.
  assign look_seq_next = (look_exit == '1) ?
      {(look_second ? look_pkt_r[2] : look_pkt_r[1]), 3'd0} : {look_pkt, look_exit + 1'b1};

  // The state after the block is only used with o_t_kill. The block then left T in the previous
  // cycle without a restart or a kill, so t_ckpt_r still holds its history and return stack, and
  // the return stack was not written. Its loop levels come from the lookup registers.

  always_comb begin
    look_state =
        apply_effect(t_ckpt_r, look_kind, 1'b1, look_exit_low, look_seq_next, look_below_top);
    look_state.lpred = loop_after;
  end

  // A block without a taken exit reports zeros, so nothing from an empty BTB way leaves the unit.
  always_comb begin
    o_pred             = '0;
    o_pred.exit_valid  = look_exit_valid;
    o_pred.exit_second = look_second;
    o_pred.exit_parcel = look_exit;
    o_pred.exit_kind   = look_kind;
    o_pred.exit_loop   = loop_wins;
    o_pred.btb_way     = look_way;
    o_pred.target      = look_target;
  end

  // The candidates load every cycle and only the valid bit waits for accept, which arrives late
  // from i_wake and i_t_ready.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_valid_r <= 1'b0;
    end else begin
      pred_valid_r <= accept;
    end
  end

  // An execute redirect takes the return stack as resolved.
  logic     restore_commit;
  ras_ptr_t resolved_ptr;
  pc_t      resolved_top;

  assign restore_commit = i_exe_restart_valid && i_exe_redirect;

  // restart state
  // A redirect with nothing unresolved restores the oldest bundle that is not delivered yet, and
  // keeps the live history and return stack only when the front end holds nothing. Every restart
  // brings its final loop levels.
  pred_ckpt_t live_state;
  pc_t        restart_below_top;
  pred_ckpt_t exe_state;
  pred_ckpt_t fix_state;

  assign live_state = o_t_kill ? look_state : t_ckpt_r;

  // The keep, apply and taken bits of an execute restart and the choice of source arrive late from
  // the execute port. Each source's states are finished before them and taken picks only the
  // history, so they drive just the last mux levels into T.
  function automatic pred_ckpt_t restart_choice(
      pred_ckpt_t ckpt, ctrl_kind_e kind, logic keep_live, logic apply, logic taken,
      logic [3:0] exit_low, pc_t seq_next, logic oldest_valid, pred_ckpt_t oldest_ckpt,
      pred_ckpt_t live, pc_t below_top);
    pred_ckpt_t applied;
    ghr_t       taken_ghr;
    pred_ckpt_t state;
    applied   = apply_effect(ckpt, kind, 1'b1, exit_low, seq_next, below_top);
    taken_ghr = applied.ghr;
    applied   = apply_effect(ckpt, kind, 1'b0, exit_low, seq_next, below_top);
    if (taken) applied.ghr = taken_ghr;
    if (keep_live && !oldest_valid) begin
      state = live;
    end else if (apply) begin
      state = applied;
    end else if (keep_live) begin
      state = oldest_ckpt;
    end else begin
      state = ckpt;
    end
    state.lpred = ckpt.lpred;
    return state;
  endfunction

  always_comb begin
    exe_state = restart_choice(
      i_exe_restart.ckpt,
      i_exe_restart.kind,
      i_exe_restart.keep_live,
      i_exe_restart.apply,
      i_exe_restart.taken,
      i_exe_restart.exit_pc[3:0],
      i_exe_restart.seq_next,
      i_oldest_valid,
      i_oldest_ckpt,
      live_state,
      restart_below_top
    );
    if (i_exe_redirect) begin
      exe_state.ras_ptr = resolved_ptr;
      exe_state.ras_top = resolved_top;
    end
    fix_state = restart_choice(
      i_fix_restart.ckpt,
      i_fix_restart.kind,
      i_fix_restart.keep_live,
      i_fix_restart.apply,
      i_fix_restart.taken,
      i_fix_restart.exit_pc[3:0],
      i_fix_restart.seq_next,
      i_oldest_valid,
      i_oldest_ckpt,
      live_state,
      restart_below_top
    );
  end

  // The second and third packets are registered beside the first to keep the increments off the
  // lookup. Every restart brings its own, summed by its source before any select, so the adders
  // stay off the restart and accept paths.
  pkt_addr_t exe_second;
  pkt_addr_t fix_second;
  pkt_addr_t look_target_second;
  pkt_addr_t exe_third;
  pkt_addr_t fix_third;
  pkt_addr_t look_target_third;

  assign exe_second         = i_exe_restart.target_second;
  assign fix_second         = i_fix_restart.target_second;
  assign look_target_second = look_target[PC_W-1:3] + 1'b1;
  assign exe_third          = i_exe_restart.target_third;
  assign fix_third          = i_fix_restart.target_third;
  assign look_target_third  = look_target[PC_W-1:3] + PKT_W'(2);

  // Next block. Both restarts come late, the front-end one from predecode in X and the execute
  // one through the loop unit's restart, so the block is first formed as if no restart came. The
  // front-end restart and then the execute restart pick their own state in the last two mux
  // levels.
  logic fix_taken;
  logic run_accept;

  assign fix_taken  = i_fix_restart_valid && started_r;
  assign run_accept = o_t_valid && i_t_ready && !o_t_kill;

  always_comb begin
    t_valid_nxt  = t_valid_r || o_t_kill;
    t_pkt_nxt    = o_t_kill ? look_target[PC_W-1:3] : t_pkt_r;
    t_second_nxt = o_t_kill ? look_target_second : t_second_r;
    t_third_nxt  = o_t_kill ? look_target_third : t_third_r;
    t_entry_nxt  = o_t_kill ? look_target[2:0] : t_entry_r;
    t_ckpt_nxt   = o_t_kill ? look_state : t_ckpt_r;
    if (run_accept) begin
      // A sequential block keeps the history and return stack of the block before it, and loses
      // the loop levels that ended there.
      t_pkt_nxt        = t_pkt_r + PKT_W'(BLOCK_PACKETS);
      t_second_nxt     = t_second_r + PKT_W'(BLOCK_PACKETS);
      t_third_nxt      = t_third_r + PKT_W'(BLOCK_PACKETS);
      t_entry_nxt      = '0;
      t_ckpt_nxt.lpred = loop_seq_after;
    end
    if (fix_taken) begin
      t_valid_nxt  = 1'b1;
      t_pkt_nxt    = i_fix_restart.target[PC_W-1:3];
      t_second_nxt = fix_second;
      t_third_nxt  = fix_third;
      t_entry_nxt  = i_fix_restart.target[2:0];
      t_ckpt_nxt   = fix_state;
    end
    if (i_exe_restart_valid) begin
      t_valid_nxt  = 1'b1;
      t_pkt_nxt    = i_exe_restart.target[PC_W-1:3];
      t_second_nxt = exe_second;
      t_third_nxt  = exe_third;
      t_entry_nxt  = i_exe_restart.target[2:0];
      t_ckpt_nxt   = exe_state;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_valid_r  <= 1'b0;
      t_pkt_r    <= '0;
      t_entry_r  <= '0;
      t_ckpt_r   <= '0;
      t_second_r <= PKT_W'(1);
      t_third_r  <= PKT_W'(2);
    end else begin
      t_valid_r  <= t_valid_nxt;
      t_pkt_r    <= t_pkt_nxt;
      t_second_r <= t_second_nxt;
      t_third_r  <= t_third_nxt;
      t_entry_r  <= t_entry_nxt;
      t_ckpt_r   <= t_ckpt_nxt;
    end
  end

  // Region attributes are looked up from the registered block, off the restart and accept paths.
  // A region write reaches the block in T in the next cycle, also while it is parked.
  gsi_ftg_region #(
      .TCM_BANK_BYTES(TCM_BANK_BYTES),
      .TCM_BASE      (TCM_BASE)
  ) u_region (
      .i_region_cfg (i_region_cfg),
      .i_static_all (i_static_all),
      .i_pkt        (t_pkt_r),
      .o_attr       (t_attr),
      .o_before_attr(before_attr)
  );

  // A bundle takes the mode of its first parcel, so an entry whose bundle starts in the packet
  // before its exit parcel's packet takes the mode of that packet.
  assign static_first[0] = t_attr[0].static_mode;
  assign static_first[1] = t_attr[1].static_mode;
  assign static_before[0] = before_attr.static_mode;
  assign static_before[1] = t_attr[0].static_mode;

  assign o_t_block.pkt = t_pkt_r;
  assign o_t_block.entry = t_entry_r;
  assign o_t_block.attr = t_attr;
  assign o_t_block.ckpt = t_ckpt_r;

  // start at the first execute restart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else begin
      started_r <= started_r || i_exe_restart_valid;
    end
  end

  // park and wake
  gsi_ftg_park u_park (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_started          (started_r),
      .i_hold             (i_hold),
      .i_restart_valid    (restart_valid),
      .i_restart_park     (restart.park),
      .i_exe_restart_valid(i_exe_restart_valid),
      .i_exe_redirect     (i_exe_redirect),
      .i_exe_park         (i_exe_restart.park),
      .i_fix_restart_valid(i_fix_restart_valid),
      .i_fix_park         (i_fix_restart.park),
      .i_restore_commit   (restore_commit),
      .i_wake             (i_wake),
      .i_wake_clear       (i_wake_clear),
      .i_wait_resolved    (i_wait_resolved),
      .i_wait_dropped     (i_wait_dropped),
      .i_loop_park        (i_loop_park),
      .i_loop_release     (i_loop_release),
      .i_park_defer       (i_park_defer),
      .i_limit_hold       (i_limit_hold),
      .o_parked           (parked),
      .o_wake_now         (wake_now),
      .o_deferring        (deferring),
      .o_release          (release_park),
      .o_wake_pending     (o_wake_pending)
  );

  // return stack: restore the top entry on a restart, push on a call
  // A predicted call is written one cycle after its block leaves T, when its exit is resolved, to
  // keep the array write off the lookup path. Its sequential block is killed in that cycle, so
  // nothing reads the entry early, and a restoring restart drops the write.
  typedef struct packed {
    logic     restore;
    ras_ptr_t restore_ptr;
    pc_t      restore_top;
    logic     push;
    ras_ptr_t push_ptr;
    pc_t      push_data;
  } ras_write_t;

  // A restart that keeps the live state leaves the predicted call's push in place.
  function automatic ras_write_t restart_ras_write(
      logic keep_live, logic apply, ctrl_kind_e kind, ras_ptr_t ptr, pc_t top, pc_t seq_next,
      logic oldest_valid, ras_ptr_t oldest_ptr, pc_t oldest_top, ras_write_t run);
    ras_write_t write;
    write             = run;
    write.restore     = !(keep_live && !oldest_valid);
    write.restore_ptr = keep_live ? oldest_ptr : ptr;
    write.restore_top = keep_live ? oldest_top : top;
    if (write.restore) begin
      write.push      = apply && (kind == CTRL_CALL);
      write.push_ptr  = ptr + 1'b1;
      write.push_data = seq_next;
    end
    return write;
  endfunction

  // The writes of each source are formed apart, and the two late restart valids pick among them in
  // the last mux levels, ahead of the pointer decode in the stack.
  ras_write_t run_ras_write;
  ras_write_t fix_ras_write;
  ras_write_t exe_ras_write;
  ras_write_t ras_write;
  logic       ras_restore;
  logic       ras_push;

  always_comb begin
    run_ras_write = '0;
    run_ras_write.push = o_t_kill && (look_kind == CTRL_CALL);
    run_ras_write.push_ptr = look_state.ras_ptr;
    run_ras_write.push_data = look_state.ras_top;
    fix_ras_write = restart_ras_write(
      i_fix_restart.keep_live,
      i_fix_restart.apply,
      i_fix_restart.kind,
      i_fix_restart.ckpt.ras_ptr,
      i_fix_restart.ckpt.ras_top,
      i_fix_restart.seq_next,
      i_oldest_valid,
      i_oldest_ckpt.ras_ptr,
      i_oldest_ckpt.ras_top,
      run_ras_write
    );
    exe_ras_write = restart_ras_write(
      i_exe_restart.keep_live,
      i_exe_restart.apply,
      i_exe_restart.kind,
      i_exe_restart.ckpt.ras_ptr,
      i_exe_restart.ckpt.ras_top,
      i_exe_restart.seq_next,
      i_oldest_valid,
      i_oldest_ckpt.ras_ptr,
      i_oldest_ckpt.ras_top,
      run_ras_write
    );
    ras_write = run_ras_write;
    if (fix_taken) ras_write = fix_ras_write;
    if (i_exe_restart_valid) ras_write = exe_ras_write;
  end

  assign ras_restore = ras_write.restore;
  assign ras_push    = ras_write.push;

  gsi_ras u_ras (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_look_ptr     (t_ckpt_r.ras_ptr),
      .o_look_below   (look_below_top),
      .i_restart_ptr  (restart.ckpt.ras_ptr),
      .o_restart_below(restart_below_top),
      .i_restore      (ras_restore),
      .i_restore_ptr  (ras_write.restore_ptr),
      .i_restore_top  (ras_write.restore_top),
      .i_push         (ras_push && !restore_commit),
      .i_push_ptr     (ras_write.push_ptr),
      .i_push_data    (ras_write.push_data),
      .i_resolve_valid(i_resolve_valid),
      .i_resolve      (i_resolve),
      .i_copy_back    (restore_commit),
      .o_resolved_ptr (resolved_ptr),
      .o_resolved_top (resolved_top)
  );

  logic unused_inputs;
  assign unused_inputs = ^{
      XIP_EN, restart.pc, restart.lstack, restart.exit_pc, restart.target,
      restart.target_second, restart.target_third, restart.ckpt.ghr, restart.taken, before_attr,
      restart.kind, restart.keep_live, restart.apply, restart.seq_next, restart.ckpt.ras_top
  };

`ifndef SYNTHESIS
  logic [PKT_W+$bits(parcel_idx_t)+$bits(pred_ckpt_t)-1:0] t_held_block;
  assign t_held_block = {t_pkt_r, t_entry_r, t_ckpt_r};

  a_t_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && o_t_valid && !i_t_ready && !o_t_kill && !restart_valid) |=>
    (o_t_valid || i_hold) && $stable(
      t_held_block
  ));
  a_quiet_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !started_r |-> !o_t_valid);
  a_parked_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (parked && !wake_now) |-> !o_t_valid);
  a_deferred_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deferring |-> !o_t_valid && !release_park);
  a_pred_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pred_valid |-> $past(accept));
  a_pred_follows_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rst_n && accept) |=> o_pred_valid);
  a_single_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cand_first_r));
  a_no_ras_write_on_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !ras_restore && !ras_push);
  a_ckpt_kept_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rst_n && accept) |=> $stable(
      t_ckpt_r.ghr
  ) && $stable(
      t_ckpt_r.ras_ptr
  ) && $stable(
      t_ckpt_r.ras_top
  ));
  a_no_lookup_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !o_t_valid && !accept);
  a_restart_levels_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_valid |-> !$isunknown(
      restart.ckpt.lpred
  ));
  a_kill_needs_pred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_t_kill |-> o_pred_valid);
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_t_valid, o_t_kill, o_pred_valid, o_held}
  ));
`endif

endmodule
