// FTG wait records: every release marks the record of its own park, the FTG never holds for a
// wait bundle whose park has been released, and two released wait bundles dropped by one redirect
// leave one latched wake
module ftg_wake
  import gsi_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input region_cfg_t [REGIONS-1:0] i_region_cfg,
    input logic                      i_static_all,
    input logic                      i_exe_restart_valid,
    input restart_t                  i_exe_restart,
    input logic                      i_exe_redirect,
    input logic                      i_resolve_valid,
    input restart_t                  i_resolve,
    input logic                      i_fix_restart_valid,
    input restart_t                  i_fix_restart,
    input logic                      i_train_valid,
    input train_t                    i_train,
    input logic                      i_btb_inval_valid,
    input pkt_addr_t                 i_btb_inval_pkt,
    input logic                      i_btb_inval_way,
    input logic                      i_oldest_valid,
    input pred_ckpt_t                i_oldest_ckpt,
    input logic                      i_hold,
    input logic                      i_x_move,
    input raw_bundle_t               i_x_bundle,
    input pc_t                       i_x_seq_next,
    input logic                      i_wake,
    input logic                      i_wake_clear,
    input logic                      i_wait_resolved,
    input logic                      i_wait_dropped,
    input logic                      i_loop_park,
    input logic                      i_loop_release,
    input logic                      i_park_defer,
    input logic                      i_limit_hold,
    input logic                      i_t_ready
);

  loop_stack_t x_lpred;
  logic        wake_pending;
  logic        held;
  logic        parked;
  logic        park_deferred;
  logic        t_valid;
  logic        t_loaded;
  block_t      t_block;
  logic        t_kill;
  logic        pred_valid;
  block_pred_t pred;

  gsi_ftg u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_region_cfg       (i_region_cfg),
      .i_static_all       (i_static_all),
      .i_exe_restart_valid(i_exe_restart_valid),
      .i_exe_restart      (i_exe_restart),
      .i_exe_redirect     (i_exe_redirect),
      .i_resolve_valid    (i_resolve_valid),
      .i_resolve          (i_resolve),
      .i_fix_restart_valid(i_fix_restart_valid),
      .i_fix_restart      (i_fix_restart),
      .i_train_valid      (i_train_valid),
      .i_train            (i_train),
      .i_btb_inval_valid  (i_btb_inval_valid),
      .i_btb_inval_pkt    (i_btb_inval_pkt),
      .i_btb_inval_way    (i_btb_inval_way),
      .i_oldest_valid     (i_oldest_valid),
      .i_oldest_ckpt      (i_oldest_ckpt),
      .i_hold             (i_hold),
      .i_x_move           (i_x_move),
      .i_x_bundle         (i_x_bundle),
      .i_x_seq_next       (i_x_seq_next),
      .o_x_lpred          (x_lpred),
      .i_wake             (i_wake),
      .i_wake_clear       (i_wake_clear),
      .o_wake_pending     (wake_pending),
      .i_wait_resolved    (i_wait_resolved),
      .i_wait_dropped     (i_wait_dropped),
      .i_loop_park        (i_loop_park),
      .i_loop_release     (i_loop_release),
      .i_park_defer       (i_park_defer),
      .i_limit_hold       (i_limit_hold),
      .o_held             (held),
      .o_parked           (parked),
      .o_park_deferred    (park_deferred),
      .o_t_valid          (t_valid),
      .o_t_loaded         (t_loaded),
      .o_t_block          (t_block),
      .o_t_kill           (t_kill),
      .i_t_ready          (i_t_ready),
      .o_pred_valid       (pred_valid),
      .o_pred             (pred)
  );

  localparam int unsigned WAIT_QUEUE = INFLIGHT_DEPTH + 2;

  logic [WAIT_QUEUE-1:0] valid;
  logic [WAIT_QUEUE-1:0] used;
  logic [WAIT_QUEUE-1:0] park_slot;
  logic [WAIT_QUEUE-1:0] loop_slot;
  logic                  release_park;
  logic                  restart_valid;
  logic                  push;

  assign valid         = u_dut.u_park.wait_valid_r;
  assign used          = u_dut.u_park.wait_used_r;
  assign park_slot     = u_dut.u_park.park_slot_r;
  assign loop_slot     = u_dut.u_park.loop_slot_r;
  assign release_park  = u_dut.u_park.release_park;
  assign restart_valid = u_dut.u_park.i_restart_valid;
  assign push          = u_dut.u_park.park_push || i_loop_park || u_dut.u_park.defer_begin;

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // The in-flight queue completes only a wait bundle that has a record, the queue has room for
  // every park it holds, and the loop unit releases only its own replayed park, never one the FTG
  // holds after a loop restart. The loop unit clears the latch only when it releases with it, and
  // a wake it releases with does not reach the FTG.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!i_wait_resolved || valid[0]);
    assume (!push || !valid[WAIT_QUEUE-1]);
    assume (!(i_loop_release && !i_loop_park && u_dut.u_park.parked_r && (park_slot != '0) &&
              (park_slot == loop_slot)));
    assume (!i_wake_clear || i_loop_release);
    assume (!(i_loop_release && i_wake));
  end

  // releases of the previous cycle
  logic ftg_released_r;
  logic loop_released_r;

  always_ff @(posedge i_clk) begin
    ftg_released_r  <= i_rst_n && release_park && !restart_valid;
    loop_released_r <= i_rst_n && i_loop_release && !i_exe_restart_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (((park_slot & (park_slot - 1'b1)) == '0) && ((loop_slot & (loop_slot - 1'b1)) == '0));
      assert (((park_slot | loop_slot | used) & ~valid) == '0);
      if (ftg_released_r) assert ((used & park_slot) == park_slot);
      if (loop_released_r) assert ((used & loop_slot) == loop_slot);
      if (u_dut.u_park.parked_r && !u_dut.u_park.defer_r && !u_dut.u_park.wake_now) begin
        assert ((park_slot & used) == '0);
      end
    end
  end

  // Redirect that drops two released wait records at once. The one-bit latch is set once, so the
  // first wait bundle to park again is released by the latch and the next one by the next wake.
  // Another redirect ends the check. A loop restart does not, and a wake it gives back counts as
  // the next wake.
  localparam logic [1:0] PAIR_IDLE = 2'd0;
  localparam logic [1:0] PAIR_LATCH = 2'd1;
  localparam logic [1:0] PAIR_WAKE = 2'd2;

  logic [WAIT_QUEUE-1:0] kept_valid;
  logic [WAIT_QUEUE-1:0] kept_park;
  logic [WAIT_QUEUE-1:0] kept_loop;
  logic [WAIT_QUEUE-1:0] kept_used;
  logic                  pair_redirect;
  logic                  begun;
  logic                  latch_taken;
  logic                  wake_taken;
  logic [           1:0] pair_r;
  logic                  pair_new_r;
  logic                  wake_seen_r;

  // records the redirect drops, with the releases of its own cycle
  assign kept_valid = i_wait_resolved ? (valid >> 1) : valid;
  assign kept_park = i_wait_resolved ? (park_slot >> 1) : park_slot;
  assign kept_loop = i_wait_resolved ? (loop_slot >> 1) : loop_slot;
  assign kept_used = kept_valid & ((i_wait_resolved ? (used >> 1) : used) |
      (release_park ? kept_park : '0) | ((i_loop_release && !i_loop_park) ? kept_loop : '0));
  assign pair_redirect = i_exe_restart_valid && i_exe_redirect &&
      ((kept_used & (kept_used - 1'b1)) != '0);
  assign begun = u_dut.u_park.parked_r && !u_dut.u_park.deferring;
  assign latch_taken = release_park || (i_loop_release && i_wake_clear);
  assign wake_taken = release_park || i_loop_release;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r      <= PAIR_IDLE;
      pair_new_r  <= 1'b0;
      wake_seen_r <= 1'b0;
    end else begin
      pair_new_r <= pair_redirect;
      if (pair_redirect) begin
        pair_r <= PAIR_LATCH;
      end else if (i_exe_restart_valid && i_exe_redirect) begin
        pair_r <= PAIR_IDLE;
      end else if ((pair_r == PAIR_LATCH) && latch_taken) begin
        pair_r <= PAIR_WAKE;
      end else if ((pair_r == PAIR_WAKE) && wake_taken) begin
        pair_r <= PAIR_IDLE;
      end
      if ((pair_r == PAIR_LATCH) && latch_taken) begin
        wake_seen_r <= u_dut.u_park.wake_return;
      end else begin
        wake_seen_r <= (pair_r == PAIR_WAKE) && (wake_seen_r || i_wake || u_dut.u_park.wake_return);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      if (pair_new_r) assert (wake_pending);
      if (pair_r == PAIR_LATCH) begin
        assert (wake_pending);
        if (begun) assert (release_park);
      end
      if (pair_r == PAIR_WAKE) begin
        if (begun && i_wake) assert (release_park);
        if (release_park) assert (i_wake || wake_seen_r);
      end
    end
  end

`ifdef FTG_WAKE_COVER
  // the whole order: two released records dropped, one park released by the latch and one by a wake
  logic pair_latch_released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pair_redirect) begin
      pair_latch_released_r <= 1'b0;
    end else if ((pair_r == PAIR_LATCH) && release_park) begin
      pair_latch_released_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      cover (pair_redirect);
      cover ((pair_r == PAIR_WAKE) && pair_latch_released_r && begun && i_wake);
    end
  end
`endif

endmodule
