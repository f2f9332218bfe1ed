// FTG park and wake
// A restart with park set holds the block in T until a wake releases it, and a wake while nothing
// is parked waits in a one-bit latch for the next park. Every parked wait bundle that has not
// completed keeps a record of whether its park has been released, so that a redirect or loop
// restart that drops a released wait bundle gives its wake back to the latch.
module gsi_ftg_park
  import gsi_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_started,
    input  logic i_hold,
    input  logic i_restart_valid,
    input  logic i_restart_park,
    input  logic i_exe_restart_valid,
    input  logic i_exe_redirect,
    input  logic i_exe_park,
    input  logic i_fix_restart_valid,
    input  logic i_fix_park,
    input  logic i_restore_commit,
    input  logic i_wake,
    input  logic i_wake_clear,
    input  logic i_wait_resolved,
    input  logic i_wait_dropped,
    input  logic i_loop_park,
    input  logic i_loop_release,
    input  logic i_park_defer,
    input  logic i_limit_hold,
    output logic o_parked,
    output logic o_wake_now,
    output logic o_deferring,
    output logic o_release,
    output logic o_wake_pending
);

  // park state
  logic parked_r;
  logic wake_pending_r;
  logic parked_nxt;
  logic wake_pending_nxt;

  // park and wake
  logic wake_now;
  logic release_park;
  logic park_push;
  logic wake_return;

  // A wait bundle that is the fall-through of a replay parks the FTG from X, before the replay,
  // but its park only begins once the replay is over and the bundle is presented. Until then a
  // wake goes to the latch, and the park joins the record of parks when it begins, behind the
  // replayed wait bundles that are delivered before it. The in-flight limit keeps the bundle from
  // being presented, so it delays the start of the park as well.
  logic defer_r;
  logic defer_seen_r;
  logic deferring;
  logic defer_begin;

  // One bit for every parked wait bundle that has not completed, oldest in bit 0, set once its
  // park is released, by the latch or by a wake in a parked cycle. A redirect that drops a
  // released wait bundle gives its wake back, because the bundle comes again and parks again.
  localparam int unsigned WAIT_QUEUE = INFLIGHT_DEPTH + 2;
  logic [WAIT_QUEUE-1:0] wait_valid_r;
  logic [WAIT_QUEUE-1:0] wait_valid_nxt;
  logic [WAIT_QUEUE-1:0] wait_used_r;
  logic [WAIT_QUEUE-1:0] wait_used_nxt;
  logic [WAIT_QUEUE-1:0] wait_youngest;
  logic                  wait_drop;

  assign wake_now       = i_wake || wake_pending_r;
  assign deferring      = defer_r && !(defer_seen_r && !i_hold && !i_limit_hold);
  assign defer_begin    = defer_r && defer_seen_r && !i_hold && !i_limit_hold;
  assign release_park   = parked_r && wake_now && !deferring;

  assign o_parked       = parked_r;
  assign o_wake_now     = wake_now;
  assign o_deferring    = deferring;
  assign o_release      = release_park;
  assign o_wake_pending = wake_pending_r;

  // Every park carries the record of its own wait bundle as a one-hot slot, which moves with the
  // record, and a release marks that record. A loop restart that parks holds for the wait bundle
  // it delivers, whose record is then the youngest one. When that bundle's park has been released
  // already, its wake is taken and the restart does not park again.
  logic [WAIT_QUEUE-1:0] park_slot_r;
  logic [WAIT_QUEUE-1:0] park_slot_nxt;
  logic [WAIT_QUEUE-1:0] loop_slot_r;
  logic [WAIT_QUEUE-1:0] loop_slot_nxt;
  logic                  loop_restart;
  logic                  park_taken;
  logic [WAIT_QUEUE-1:0] loop_valid;
  logic [WAIT_QUEUE-1:0] loop_used;
  logic [WAIT_QUEUE-1:0] loop_youngest;

  // First free slot of a record queue filled from bit 0. The records are contiguous from bit 0, so
  // the slot above the youngest one is free, and no carry chain sits on the exe restart paths.
  function automatic logic [WAIT_QUEUE-1:0] free_slot(logic [WAIT_QUEUE-1:0] valid);
    return ~valid & {valid[WAIT_QUEUE-2:0], 1'b1};
  endfunction

  // park and wake
  always_comb begin
    parked_nxt       = parked_r;
    wake_pending_nxt = wake_pending_r;
    if (i_restart_valid) begin
      parked_nxt = i_restart_park && !park_taken;
    end else if (release_park) begin
      parked_nxt = 1'b0;
    end
    if (release_park) begin
      wake_pending_nxt = 1'b0;
    end else if (i_wake) begin
      wake_pending_nxt = 1'b1;
    end else if (i_wake_clear) begin
      wake_pending_nxt = 1'b0;
    end
    if (wake_return) begin
      wake_pending_nxt = 1'b1;
    end
  end

  // wake latch bookkeeping
  assign park_push = i_fix_restart_valid && i_fix_park && i_started && !i_exe_restart_valid;
  assign loop_restart = i_exe_restart_valid && !i_exe_redirect;

  always_comb begin
    wait_valid_nxt = wait_valid_r;
    wait_used_nxt  = wait_used_r;
    park_slot_nxt  = park_slot_r;
    loop_slot_nxt  = loop_slot_r;
    if (i_wait_resolved) begin
      wait_valid_nxt = wait_valid_r >> 1;
      wait_used_nxt  = wait_used_r >> 1;
      park_slot_nxt  = park_slot_r >> 1;
      loop_slot_nxt  = loop_slot_r >> 1;
    end
    if (defer_begin) begin
      park_slot_nxt  = free_slot(wait_valid_nxt);
      wait_valid_nxt = {wait_valid_nxt[WAIT_QUEUE-2:0], 1'b1};
    end

    // A park released in the cycle of a restart takes its wake before the restart drops it.
    if (release_park) begin
      wait_used_nxt = wait_used_nxt | park_slot_nxt;
    end
    if (i_loop_release && !i_loop_park) begin
      wait_used_nxt = wait_used_nxt | loop_slot_nxt;
    end

    // A loop restart keeps the delivered bundles and drops at most the parked wait bundle in X,
    // which is the youngest entry. A deferred park has no entry yet. A replayed wait bundle that
    // is released in the cycle of a redirect, before its delivery, is dropped without an entry.
    wait_youngest = wait_valid_nxt & ~(wait_valid_nxt >> 1);
    wait_drop = loop_restart && i_wait_dropped && !defer_r;

    // The records after a loop restart are worked out as if the restart were certain, because
    // the redirect and restart valids arrive late, and they only gate the result below.
    loop_valid = wait_valid_nxt;
    loop_used = wait_used_nxt;
    if (i_wait_dropped && !defer_r) begin
      loop_valid = loop_valid & ~wait_youngest;
      loop_used  = loop_used & ~wait_youngest;
    end else if (i_loop_park) begin
      if (i_loop_release) begin
        loop_used = loop_used | free_slot(loop_valid);
      end
      loop_valid = {loop_valid[WAIT_QUEUE-2:0], 1'b1};
    end
    loop_youngest = loop_valid & ~(loop_valid >> 1);

    wake_return = (i_restore_commit && ((wait_used_nxt != '0) || (i_loop_park && i_loop_release))) ||
        (wait_drop && ((wait_used_nxt & wait_youngest) != '0));
    if (i_restore_commit) begin
      wait_valid_nxt = '0;
      wait_used_nxt  = '0;
      park_slot_nxt  = '0;
      loop_slot_nxt  = '0;
    end else if (wait_drop) begin
      wait_valid_nxt = wait_valid_nxt & ~wait_youngest;
      wait_used_nxt  = wait_used_nxt & ~wait_youngest;
      park_slot_nxt  = park_slot_nxt & ~wait_youngest;
      loop_slot_nxt  = loop_slot_nxt & ~wait_youngest;
    end else begin
      // A deferred park has no slot until it begins.
      if (park_push) begin
        park_slot_nxt = '0;
        if (!i_park_defer) begin
          park_slot_nxt  = free_slot(wait_valid_nxt);
          wait_valid_nxt = {wait_valid_nxt[WAIT_QUEUE-2:0], 1'b1};
        end
      end
      // replayed wait bundle
      if (i_loop_park) begin
        loop_slot_nxt = free_slot(wait_valid_nxt);
        if (i_loop_release) begin
          wait_used_nxt = wait_used_nxt | loop_slot_nxt;
        end
        wait_valid_nxt = {wait_valid_nxt[WAIT_QUEUE-2:0], 1'b1};
      end
    end

    // park of a loop restart
    park_taken = loop_restart && i_exe_park && ((loop_used & loop_youngest) != '0);
    if (loop_restart && i_exe_park) begin
      park_slot_nxt = loop_youngest;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r       <= 1'b0;
      wake_pending_r <= 1'b0;
      wait_valid_r   <= '0;
      wait_used_r    <= '0;
      park_slot_r    <= '0;
      loop_slot_r    <= '0;
      defer_r        <= 1'b0;
      defer_seen_r   <= 1'b0;
    end else begin
      if (i_restart_valid) begin
        defer_r      <= park_push && i_park_defer;
        defer_seen_r <= park_push && i_park_defer && i_hold;
      end else if (defer_begin) begin
        defer_r      <= 1'b0;
        defer_seen_r <= 1'b0;
      end else if (defer_r && i_hold) begin
        defer_seen_r <= 1'b1;
      end
      parked_r       <= parked_nxt;
      wake_pending_r <= wake_pending_nxt;
      wait_valid_r   <= wait_valid_nxt;
      wait_used_r    <= wait_used_nxt;
      park_slot_r    <= park_slot_nxt;
      loop_slot_r    <= loop_slot_nxt;
    end
  end

`ifndef SYNTHESIS
  a_wait_queue_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wait_valid_r & (wait_valid_r + 1'b1)) == '0);
  a_wait_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wait_resolved |-> wait_valid_r[0]);

  a_wait_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (park_push || i_loop_park || defer_begin) |-> !wait_valid_r[WAIT_QUEUE-1]);

  a_release_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && release_park && !i_restart_valid) |=> ((wait_used_r & park_slot_r) == park_slot_r));

  a_park_slot_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(park_slot_r));
  a_loop_slot_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(loop_slot_r));
  a_slots_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((park_slot_r | loop_slot_r | wait_used_r) & ~wait_valid_r) == '0);

  a_loop_release_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && i_loop_release && !i_exe_restart_valid) |=> ((wait_used_r & loop_slot_r) == loop_slot_r));

  // The FTG never holds for a wait bundle whose park has been released.
  a_held_park_unreleased :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (parked_r && !defer_r && !wake_now) |-> ((park_slot_r & wait_used_r) == '0));

  a_released_redirect_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && i_restore_commit && !i_wait_resolved && ((wait_used_r & wait_valid_r) != '0)) |=>
    wake_pending_r);

  // A latched wake stays until a park takes it or the loop unit releases with it.
  a_latch_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && wake_pending_r && !release_park && !i_wake_clear) |=> wake_pending_r);

  a_deferred_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) defer_r |-> parked_r);
  a_defer_from_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && i_restart_valid && !(park_push && i_park_defer)) |=> !defer_r);
  a_deferred_wake_latched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && deferring && i_wake && !i_restart_valid) |=> wake_pending_r);
`endif

endmodule
