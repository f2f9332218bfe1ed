// FTG loop predictor
// The levels held with the T block are matched against its two packets in the lookup cycle. The
// first level that loops back inside the block gives a taken exit to its start, and levels on their
// last run that end before it are popped. In the resolve cycle the loop exit is weighed against the
// first taken BTB exit. A second copy of the stack follows the bundles in fetch order as they leave
// X, so predecode can check every loop-end bundle and a front-end correction knows the exact state.
module gsi_lpred
  import gsi_pkg::*;
  import gsi_lpred_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  loop_stack_t       i_lpred,
    input  pkt_addr_t         i_first_pkt,
    input  pkt_addr_t         i_second_pkt,
    input  pkt_addr_t         i_third_pkt,
    input  parcel_idx_t       i_entry,
    output loop_stack_t       o_seq_after,
    input  logic              i_btb_valid,
    input  logic        [3:0] i_btb_pos,
    output logic              o_exit_valid,
    output logic              o_loop_wins,
    output logic              o_exit_second,
    output parcel_idx_t       o_exit_parcel,
    output pc_t               o_target,
    output loop_stack_t       o_after,
    input  logic              i_exe_restart_valid,
    input  loop_stack_t       i_exe_lpred,
    input  logic              i_x_move,
    input  raw_bundle_t       i_x_bundle,
    input  pc_t               i_x_seq_next,
    output loop_stack_t       o_x_lpred
);

  typedef logic [3:0] window_pos_t;

  // loop ends inside the block
  // A level's exit parcel is the one before its end, so the end is compared as it is and the
  // decrement stays out of the lookup.
  logic        [LOOP_LEVELS-1:0] hit;
  window_pos_t [LOOP_LEVELS-1:0] pos;

  always_comb begin
    for (int i = 0; i < LOOP_LEVELS; i++) begin
      pkt_addr_t   end_pkt;
      parcel_idx_t end_parcel;
      logic        in_first;
      logic        in_second;
      logic        in_third;
      end_pkt    = i_lpred[i].loop_end[PC_W-1:3];
      end_parcel = i_lpred[i].loop_end[2:0];
      in_first   = (end_pkt == i_first_pkt) && (end_parcel > i_entry);
      in_second  = end_pkt == i_second_pkt;
      in_third   = (end_pkt == i_third_pkt) && (end_parcel == '0);
      hit[i]     = i_lpred[i].valid && (in_first || in_second || in_third);
      pos[i]     = {(in_second && (end_parcel != '0)) || in_third, end_parcel - 1'b1};
    end
  end

  // loop-end rule along the block
  // An outer level can only act after every level inside it has popped, and not at a parcel
  // before the one where the last of them popped.
  logic                          back;
  window_pos_t                   back_pos;
  pc_t                           back_target;
  logic        [            1:0] pops;
  logic        [LOOP_LEVELS-1:0] chain;
  window_pos_t [LOOP_LEVELS-1:0] chain_pos;
  loop_stack_t                   popped;
  loop_stack_t                   loop_after;

  always_comb begin
    logic        open;
    window_pos_t last_pos;
    back        = 1'b0;
    back_pos    = '0;
    back_target = '0;
    pops        = 2'd0;
    chain       = '0;
    chain_pos   = '0;
    open        = 1'b1;
    last_pos    = '0;
    for (int i = 0; i < LOOP_LEVELS; i++) begin
      if (open && hit[i] && (pos[i] >= last_pos)) begin
        if (loop_last_run(i_lpred[i].buffered, i_lpred[i].count)) begin
          pops         = pops + 2'd1;
          chain[i]     = 1'b1;
          chain_pos[i] = pos[i];
          last_pos     = pos[i];
        end else begin
          back        = 1'b1;
          back_pos    = pos[i];
          back_target = i_lpred[i].start;
          open        = 1'b0;
        end
      end else begin
        open = 1'b0;
      end
    end
  end

  always_comb begin
    popped     = loop_pop(i_lpred, pops);
    loop_after = popped;
    if (back) loop_after[0].count = popped[0].count - 1'b1;
  end

  assign o_seq_after = popped;

  // registered for the resolve cycle
  logic                          back_r;
  window_pos_t                   back_pos_r;
  pc_t                           back_target_r;
  loop_stack_t                   loop_after_r;
  loop_stack_t                   lpred_r;
  logic        [LOOP_LEVELS-1:0] chain_r;
  window_pos_t [LOOP_LEVELS-1:0] chain_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_r  <= 1'b0;
      chain_r <= '0;
    end else begin
      back_r  <= back;
      chain_r <= chain;
    end
  end

  always_ff @(posedge i_clk) begin
    back_pos_r    <= back_pos;
    back_target_r <= back_target;
    loop_after_r  <= loop_after;
    lpred_r       <= i_lpred;
    chain_pos_r   <= chain_pos;
  end

  // loop exit against the first taken BTB exit
  // A transfer cannot end on a loop end without a loop fault, so the loop exit wins a tie.
  logic [1:0] btb_pops;

  always_comb begin
    btb_pops = 2'd0;
    for (int i = 0; i < LOOP_LEVELS; i++) begin
      if (chain_r[i] && (chain_pos_r[i] <= i_btb_pos)) btb_pops = btb_pops + 2'd1;
    end
  end

  assign o_exit_valid  = back_r;
  assign o_loop_wins   = back_r && (!i_btb_valid || (back_pos_r <= i_btb_pos));
  assign o_exit_second = back_pos_r[3];
  assign o_exit_parcel = back_pos_r[2:0];
  assign o_target      = back_target_r;
  assign o_after       = o_loop_wins ? loop_after_r : loop_pop(lpred_r, btb_pops);

  // stack in fetch order, before the bundle in X
  header_t     x_header;
  slot_t       x_last_slot;
  pc_t         x_seq_next;
  loop_level_t x_setup_level;
  loop_step_t  x_end_step;
  loop_stack_t x_lpred_r;

  // The address after the bundle comes registered from the aligner, so no adder lies before the
  // loop-end compare.
  assign x_header = header_t'(i_x_bundle.parcels[0]);
  assign x_last_slot = bundle_last_slot(i_x_bundle.parcels, i_x_bundle.len);
  assign x_seq_next = i_x_seq_next;

  always_comb begin
    x_setup_level =
        loop_setup_level(x_last_slot, i_x_bundle.pc, i_x_bundle.len, i_x_bundle.lbuf_en);
    x_setup_level.start = x_seq_next;
  end

  assign x_end_step = loop_end_step(x_lpred_r, x_seq_next);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_lpred_r <= '0;
    end else if (i_exe_restart_valid) begin
      x_lpred_r <= i_exe_lpred;
    end else if (i_x_move && (i_x_bundle.fault == FAULT_NONE)) begin
      x_lpred_r <= loop_bundle_effect(
          x_lpred_r,
          x_header.ctrl,
          x_header.loop_pop,
          x_setup_level,
          x_end_step.after,
          i_x_bundle.pred_taken
      );
    end
  end

  assign o_x_lpred = x_lpred_r;

  logic unused_x_bundle;
  assign unused_x_bundle = ^{
      i_x_bundle,
      x_header,
      x_setup_level,
      x_end_step.back,
      x_end_step.back_level,
      x_end_step.target,
      x_end_step.target_second,
      x_end_step.target_third
  };

`ifndef SYNTHESIS
  a_chain_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (chain_r[0] || !chain_r[1]) && (chain_r[1] || !chain_r[2]));
  a_chain_before_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (back_r && chain_r[0]) |-> (chain_pos_r[0] <= back_pos_r));
  a_levels_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (x_lpred_r[0].valid || !x_lpred_r[1].valid) && (x_lpred_r[1].valid || !x_lpred_r[2].valid));
  a_x_lpred_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(x_lpred_r));
  a_x_seq_next_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_x_move |-> (i_x_seq_next == (i_x_bundle.pc + pc_t'(i_x_bundle.len))));
`endif

endmodule
