// Loop stack at delivery
// The three levels are checked against the bundle on the port in one cycle for the loop end rule
// and the loop faults, and the stack takes the result when decode accepts the bundle. An execute
// redirect restores it from the in-flight queue, and an interrupt entry saves and clears it.
// CTRL.LBUF_EN is read only as the setup saw it when it was cut and at a redirect.
module gsi_loop_stack
  import gsi_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_lbuf_en,
    input  pc_t                           i_seq_next,
    input  header_t                       i_header,
    input  loop_slot_t                    i_setup,
    input  logic                          i_setup_lbuf,
    input  logic                          i_pred_taken,
    output logic        [LOOP_LEVELS-1:0] o_match,
    output logic        [LOOP_LEVELS-1:0] o_pops,
    output logic        [LOOP_LEVELS-1:0] o_back,
    output logic        [            1:0] o_back_level,
    output pc_t                           o_back_target,
    output logic        [            1:0] o_depth,
    output logic                          o_loop_fault,
    output logic        [LOOP_LEVELS-1:0] o_eligible,
    output logic        [LOOP_LEVELS-1:0] o_ftg_fetch,
    input  logic                          i_update,
    input  logic        [LOOP_LEVELS-1:0] i_drop,
    input  logic                          i_restart,
    input  logic                          i_restart_live,
    output loop_stack_t                   o_stack,
    output loop_stack_t                   o_stack_after,
    output loop_stack_t                   o_lpred_live,
    output loop_stack_t                   o_lpred_restart,
    input  logic                          i_exe_redirect,
    input  logic                          i_exe_valid,
    input  logic                          i_exe_taken,
    input  logic                          i_exe_again,
    input  logic                          i_exe_loop_save,
    input  logic                          i_exe_loop_restore,
    input  loop_stack_t                   i_exe_loop_stack,
    input  loop_stack_t                   i_exe_lstack,
    input  logic                          i_exe_keep_live,
    input  ctrl_kind_e                    i_exe_kind,
    input  loop_stack_t                   i_exe_next_lstack,
    input  logic                          i_exe_next_valid,
    input  logic        [            1:0] i_exe_loop_pop,
    input  logic                          i_exe_faulted,
    output loop_stack_t                   o_lpred_restored,
    output loop_stack_t                   o_saved
);

  typedef logic [1:0] level_t;

  // number of active levels
  function automatic level_t stack_depth(loop_stack_t stack);
    level_t levels_used;
    levels_used = 2'd0;
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (stack[level].valid) levels_used = 2'(level + 1);
    end
    return levels_used;
  endfunction

  // drop the innermost levels
  function automatic loop_stack_t stack_pop(loop_stack_t stack, logic [1:0] levels);
    loop_stack_t next;
    level_t      levels_used;
    next        = stack;
    levels_used = stack_depth(stack);
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if ((level < int'(levels_used)) && (level >= int'(levels_used) - int'(levels)))
        next[level] = '0;
    end
    return next;
  endfunction

  // loop stack as the FTG loop predictor holds it, innermost level first
  function automatic loop_stack_t lpred_form(loop_stack_t stack,
                                             logic [LOOP_LEVELS-1:0] fetch_only);
    loop_stack_t lpred;
    level_t      levels_used;
    lpred       = '0;
    levels_used = stack_depth(stack);
    for (int slot = 0; slot < LOOP_LEVELS; slot++) begin
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        if ((slot < int'(levels_used)) && (level == int'(levels_used) - 1 - slot)) begin
          lpred[slot]          = stack[level];
          lpred[slot].buffered = stack[level].buffered && !fetch_only[level];
        end
      end
    end
    return lpred;
  endfunction

  // A level is fetch only when its setup or the last redirect saw LBUF_EN clear, or from the
  // loop restart that follows the drop of its capture for its content. Until that restart a
  // dropped level is neither captured again nor handed to the FTG, so a restart of another level
  // leaves it buffered in the FTG's view. The FTG bit says whether the FTG loop predictor takes
  // the level's loop-backs, as it was last told.
  loop_stack_t                   stack_r;
  logic        [LOOP_LEVELS-1:0] fetch_only_r;
  logic        [LOOP_LEVELS-1:0] dropped_r;
  logic        [LOOP_LEVELS-1:0] ftg_fetch_r;
  loop_stack_t                   saved_r;

  logic                          is_setup;
  logic                          is_xfer;
  level_t                        depth;
  logic        [LOOP_LEVELS-1:0] match;
  logic        [LOOP_LEVELS-1:0] pops;
  logic        [LOOP_LEVELS-1:0] back;
  level_t                        back_level;
  logic                          back_any;
  pc_t                           setup_end;

  assign is_setup  = (i_header.ctrl == CTRL_LOOP);
  assign is_xfer   = is_transfer(i_header.ctrl);
  assign depth     = stack_depth(stack_r);
  assign setup_end = i_seq_next + PC_W'(i_setup.length);

  always_comb begin
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      match[level]      = stack_r[level].valid && (stack_r[level].loop_end == i_seq_next);
      o_eligible[level] = stack_r[level].buffered && !fetch_only_r[level] && !dropped_r[level];
    end
  end

  // Levels are checked from the innermost outward. Matching levels at count one pop, and the first
  // matching level above one loops back.
  always_comb begin
    logic active;
    active     = 1'b1;
    pops       = '0;
    back_any   = 1'b0;
    back_level = '0;
    for (int level = LOOP_LEVELS - 1; level >= 0; level--) begin
      if (stack_r[level].valid && active) begin
        if (!match[level]) begin
          active = 1'b0;
        end else if (stack_r[level].count == LOOP_COUNT_W'(1)) begin
          pops[level] = 1'b1;
        end else begin
          back_any   = 1'b1;
          back_level = level_t'(level);
          active     = 1'b0;
        end
      end
    end
  end

  // Level numbers select through one-hot masks, because a two-bit index could pass the third level.
  always_comb begin
    o_back_target = '0;
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      back[level] = back_any && (back_level == level_t'(level));
      if (back[level]) o_back_target = stack_r[level].start;
    end
  end

  // loop faults
  always_comb begin
    o_loop_fault = 1'b0;
    if (is_setup && ((i_setup.count == '0) || (i_setup.length == '0) || (depth == 2'd3))) begin
      o_loop_fault = 1'b1;
    end
    if ((is_setup || is_xfer) && (match != '0)) o_loop_fault = 1'b1;
    if (is_xfer && (i_header.loop_pop > depth)) o_loop_fault = 1'b1;
  end

  // stack after the bundle
  loop_stack_t                   stack_after;
  logic        [LOOP_LEVELS-1:0] fetch_only_after;
  logic        [LOOP_LEVELS-1:0] dropped_after;
  logic        [LOOP_LEVELS-1:0] ftg_fetch_after;
  logic        [LOOP_LEVELS-1:0] ftg_fetch_restart;

  always_comb begin
    stack_after      = stack_r;
    fetch_only_after = fetch_only_r;
    dropped_after    = dropped_r;
    ftg_fetch_after  = ftg_fetch_r;
    if (is_setup) begin
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        if (depth == level_t'(level)) begin
          stack_after[level].valid    = 1'b1;
          stack_after[level].buffered = i_setup.buffered;
          stack_after[level].start    = i_seq_next;
          stack_after[level].loop_end = setup_end;
          stack_after[level].count    = i_setup.count;
          fetch_only_after[level]     = !(i_setup.buffered && i_setup_lbuf);
          dropped_after[level]        = 1'b0;
          ftg_fetch_after[level]      = !(i_setup.buffered && i_setup_lbuf);
        end
      end
    end else if (is_xfer) begin
      if (i_pred_taken) stack_after = stack_pop(stack_r, i_header.loop_pop);
    end else begin
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        if (pops[level]) stack_after[level] = '0;
        if (back[level]) stack_after[level].count = stack_r[level].count - 1'b1;
      end
    end

    // The FTG predicts fall-through at a dropped level's end, so its loop-back is a loop restart
    // and runs from fetch from there. An overflow found at the loop end is that restart already.
    fetch_only_after = fetch_only_after | ((dropped_r | i_drop) & back);
    dropped_after    = (dropped_after | i_drop) & ~fetch_only_after;
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (!stack_after[level].valid) begin
        fetch_only_after[level] = 1'b0;
        dropped_after[level]    = 1'b0;
        ftg_fetch_after[level]  = 1'b0;
      end
    end
  end

  // A loop restart tells the FTG which levels run from fetch. After a configuration write it
  // restarts from the live stack, otherwise from the stack after the delivered bundle.
  assign o_lpred_restart = i_restart_live ? lpred_form(
      stack_r, fetch_only_r
  ) : lpred_form(
      stack_after, fetch_only_after
  );
  assign o_lpred_live = lpred_form(stack_r, fetch_only_r);

  always_comb begin
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (i_restart_live) begin
        ftg_fetch_restart[level] = stack_r[level].valid &&
            !(stack_r[level].buffered && !fetch_only_r[level]);
      end else begin
        ftg_fetch_restart[level] = stack_after[level].valid &&
            !(stack_after[level].buffered && !fetch_only_after[level]);
      end
    end
  end

  // restore on an execute redirect
  // The stack after a completing bundle is chosen from registered fields for both branch outcomes,
  // so the execute inputs only pick among finished stacks.
  loop_stack_t                   restored;
  loop_stack_t                   restored_live;
  logic        [LOOP_LEVELS-1:0] restored_fetch;
  loop_stack_t                   exe_popped;
  loop_stack_t                   completed_taken;
  loop_stack_t                   completed_not_taken;
  logic                          exe_completes;

  assign exe_popped    = stack_pop(i_exe_lstack, i_exe_loop_pop);
  assign exe_completes = i_exe_valid && !i_exe_again && !i_exe_faulted;

  always_comb begin
    if (is_transfer(i_exe_kind)) begin
      completed_taken     = exe_popped;
      completed_not_taken = i_exe_lstack;
    end else if (i_exe_next_valid) begin
      completed_taken     = i_exe_next_lstack;
      completed_not_taken = i_exe_next_lstack;
    end else begin
      completed_taken     = stack_r;
      completed_not_taken = stack_r;
    end
  end

  always_comb begin
    if (i_exe_keep_live) begin
      restored = stack_r;
    end else if (!exe_completes) begin
      restored = i_exe_lstack;
    end else if (i_exe_taken) begin
      restored = completed_taken;
    end else begin
      restored = completed_not_taken;
    end
  end

  always_comb begin
    if (i_exe_loop_save) begin
      restored_live = '0;
    end else if (i_exe_loop_restore) begin
      restored_live = i_exe_loop_stack;
    end else begin
      restored_live = restored;
    end
  end

  // The redirect reads LBUF_EN for every level it leaves on the stack.
  always_comb begin
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      restored_fetch[level] = !(restored_live[level].buffered && i_lbuf_en);
    end
  end

  // levels that LBUF_EN leaves to fetch
  function automatic logic [LOOP_LEVELS-1:0] lbuf_fetch_only(loop_stack_t stack, logic lbuf_en);
    logic [LOOP_LEVELS-1:0] fetch_only;
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      fetch_only[level] = !(stack[level].buffered && lbuf_en);
    end
    return fetch_only;
  endfunction

  // FTG form of the restored stack
  // Every candidate stack is put in the FTG's order before the select, because the level count
  // of a late-selected stack would put the slot shift behind the execute inputs.
  loop_stack_t lpred_stack_r;
  loop_stack_t lpred_lstack;
  loop_stack_t lpred_completed_taken;
  loop_stack_t lpred_completed_not_taken;
  loop_stack_t lpred_exe_loop_stack;

  assign lpred_stack_r = lpred_form(stack_r, lbuf_fetch_only(stack_r, i_lbuf_en));
  assign lpred_lstack = lpred_form(i_exe_lstack, lbuf_fetch_only(i_exe_lstack, i_lbuf_en));
  assign lpred_completed_taken = lpred_form(
      completed_taken, lbuf_fetch_only(completed_taken, i_lbuf_en)
  );
  assign lpred_completed_not_taken = lpred_form(
      completed_not_taken, lbuf_fetch_only(completed_not_taken, i_lbuf_en)
  );
  assign lpred_exe_loop_stack = lpred_form(
      i_exe_loop_stack, lbuf_fetch_only(i_exe_loop_stack, i_lbuf_en)
  );

  always_comb begin
    if (i_exe_loop_save) begin
      o_lpred_restored = '0;
    end else if (i_exe_loop_restore) begin
      o_lpred_restored = lpred_exe_loop_stack;
    end else if (i_exe_keep_live) begin
      o_lpred_restored = lpred_stack_r;
    end else if (!exe_completes) begin
      o_lpred_restored = lpred_lstack;
    end else if (i_exe_taken) begin
      o_lpred_restored = lpred_completed_taken;
    end else begin
      o_lpred_restored = lpred_completed_not_taken;
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stack_r      <= '0;
      fetch_only_r <= '0;
      dropped_r    <= '0;
      ftg_fetch_r  <= '0;
      saved_r      <= '0;
    end else if (i_exe_redirect) begin
      stack_r   <= restored_live;
      dropped_r <= '0;
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        fetch_only_r[level] <= restored_live[level].valid && restored_fetch[level];
        ftg_fetch_r[level]  <= restored_live[level].valid && restored_fetch[level];
      end
      if (i_exe_loop_save) saved_r <= restored;
    end else begin
      if (i_update) begin
        stack_r      <= stack_after;
        fetch_only_r <= fetch_only_after;
        dropped_r    <= dropped_after;
        ftg_fetch_r  <= ftg_fetch_after;
      end
      if (i_restart) ftg_fetch_r <= ftg_fetch_restart;
    end
  end

  assign o_match       = match;
  assign o_pops        = pops;
  assign o_back        = back;
  assign o_back_level  = back_level;
  assign o_depth       = depth;
  assign o_ftg_fetch   = ftg_fetch_r;
  assign o_stack       = stack_r;
  assign o_stack_after = stack_after;
  assign o_saved       = saved_r;

  logic unused_header;
  assign unused_header = ^{i_header.decode, i_header.wait_kind, i_header.hint, i_header.cmask,
                           i_header.slots_m1, i_setup.rsvd};

  // assertions
`ifndef SYNTHESIS
  // verilog_format: off
  a_stack_packed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stack_r[0].valid || !stack_r[1].valid) && (stack_r[1].valid || !stack_r[2].valid));

  a_counts_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!stack_r[0].valid || (stack_r[0].count != '0)) &&
    (!stack_r[1].valid || (stack_r[1].count != '0)) &&
    (!stack_r[2].valid || (stack_r[2].count != '0)));

  a_back_one_hot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(back));

  a_no_push_past_three : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_update && is_setup) |-> (depth != 2'd3));

  a_fetch_only_live : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((fetch_only_r | dropped_r) & ~{stack_r[2].valid, stack_r[1].valid, stack_r[0].valid}) == '0);

  a_dropped_buffered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dropped_r & fetch_only_r) == '0);
  // verilog_format: on
`endif

endmodule
