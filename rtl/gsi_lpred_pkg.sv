// Loop stack rules shared by predecode and the FTG loop predictor
package gsi_lpred_pkg;
  import gsi_pkg::*;

  // outcome of the loop-end rule at one bundle
  typedef struct packed {
    logic        back;           // a level loops back
    logic [1:0]  back_level;     // index of that level
    pc_t         target;         // start of that level
    pkt_addr_t   target_second;  // the two packets after the start's packet
    pkt_addr_t   target_third;
    loop_stack_t after;          // stack after the bundle
  } loop_step_t;

  // drop the innermost levels
  function automatic loop_stack_t loop_pop(loop_stack_t stack, logic [1:0] levels);
    loop_stack_t result;
    result = '0;
    for (int i = 0; i < LOOP_LEVELS; i++) begin
      for (int n = 0; n < LOOP_LEVELS; n++) begin
        if ((levels == 2'(n)) && (i + n < LOOP_LEVELS)) result[i] = stack[i+n];
      end
    end
    return result;
  endfunction

  // A fourth level pushes the outermost one out. Its setup faults at delivery, and the redirect
  // that follows reloads the stack.
  function automatic loop_stack_t loop_push(loop_stack_t stack, loop_level_t level);
    loop_stack_t result;
    result[0] = level;
    for (int i = 1; i < LOOP_LEVELS; i++) result[i] = stack[i-1];
    return result;
  endfunction

  // A buffered level leaves its loop-backs to the loop buffer, so fetch treats it like count one.
  function automatic logic loop_last_run(logic buffered, logic [LOOP_COUNT_W-1:0] count);
    return buffered || (count == LOOP_COUNT_W'(1));
  endfunction

  // loop-end rule: from the innermost level, pop matching levels on their last run until the first
  // matching level that loops back
  // Every level's count-down and next packets are formed before the match is known, so only
  // selects follow the address compare.
  function automatic loop_step_t loop_end_step(loop_stack_t stack, pc_t end_pc);
    loop_step_t        step;
    loop_stack_t       counted;
    loop_stack_t       kept;
    logic              open;
    logic        [1:0] pops;
    step.back          = 1'b0;
    step.back_level    = 2'd0;
    step.target        = '0;
    step.target_second = '0;
    step.target_third  = '0;
    open               = 1'b1;
    pops               = 2'd0;
    counted            = stack;
    for (int i = 0; i < LOOP_LEVELS; i++) begin
      counted[i].count = stack[i].count - 1'b1;
      if (open && stack[i].valid && (stack[i].loop_end == end_pc)) begin
        if (loop_last_run(stack[i].buffered, stack[i].count)) begin
          pops = pops + 2'd1;
        end else begin
          step.back          = 1'b1;
          step.back_level    = 2'(i);
          step.target        = stack[i].start;
          step.target_second = stack[i].start[PC_W-1:3] + 1'b1;
          step.target_third  = stack[i].start[PC_W-1:3] + PKT_W'(2);
          open               = 1'b0;
        end
      end else begin
        open = 1'b0;
      end
    end
    kept       = loop_pop(stack, pops);
    step.after = kept;
    if (step.back) step.after[0] = loop_pop(counted, pops) [0];
    return step;
  endfunction

  // level pushed by a loop setup, invalid for a zero count or length
  // Start and end are both added to the bundle address, so the two adders work side by side.
  function automatic loop_level_t loop_setup_level(slot_t last_slot, pc_t pc, bundle_len_t len,
                                                   logic lbuf_en);
    logic        [LOOP_COUNT_W-1:0] count;
    logic        [  LOOP_LEN_W-1:0] length;
    logic        [    LOOP_LEN_W:0] body;
    loop_level_t                    level;
    count          = last_slot[LOOP_COUNT_W-1:0];
    length         = last_slot[LOOP_COUNT_W+:LOOP_LEN_W];
    body           = {1'b0, length} + {{(LOOP_LEN_W + 1 - $bits(len)) {1'b0}}, len};
    level.valid    = (count != '0) && (length != '0);
    level.buffered = last_slot[LOOP_COUNT_W+LOOP_LEN_W] && lbuf_en;
    level.start    = pc + pc_t'(len);
    level.loop_end = pc + pc_t'(body);
    level.count    = count;
    return level;
  endfunction

  // loop stack after a bundle that is not faulted, given the loop-end rule at its end
  function automatic loop_stack_t loop_bundle_effect(
      loop_stack_t stack, ctrl_kind_e ctrl, logic [1:0] loop_pop_levels, loop_level_t setup_level,
      loop_stack_t end_after, logic taken);
    if (ctrl == CTRL_LOOP) begin
      return setup_level.valid ? loop_push(stack, setup_level) : stack;
    end
    if (is_transfer(ctrl) && taken) begin
      return loop_pop(stack, loop_pop_levels);
    end
    return end_after;
  endfunction

  // last slot of a bundle, which holds a transfer or loop setup
  function automatic slot_t bundle_last_slot(parcel_t [MAX_PARCELS-1:0] parcels, bundle_len_t len);
    slot_t last_slot;
    last_slot = '0;
    for (int n = MIN_PARCELS; n <= MAX_PARCELS; n++) begin
      if (len == bundle_len_t'(n)) last_slot = {parcels[n-1], parcels[n-2]};
    end
    return last_slot;
  endfunction

endpackage
