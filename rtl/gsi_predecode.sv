// Predecode of the bundle in X
//
// The header of the raw bundle register is decoded for illegal encodings, control kind and wait
// kind, and the block prediction captured at the cut is checked against the bundle's own parcels
// and against the loop stack in fetch order. From these the predicted next address is made final,
// and a bundle in its first X cycle can raise a front-end correction, park the front end,
// invalidate a false BTB hit or stop delivery.
module gsi_predecode
  import gsi_pkg::*;
  import gsi_lpred_pkg::*;
#(
    parameter bit DECOMP_EN = 1'b1
) (
    input  logic                          i_first,
    input  pc_t                           i_pc,
    input  bundle_len_t                   i_len,
    input  pc_t                           i_seq_next,
    input  parcel_t     [MAX_PARCELS-1:0] i_parcels,
    input  fault_e                        i_fetch_fault,
    input  logic                          i_static_mode,
    input  pred_ckpt_t                    i_ckpt,
    input  logic        [            3:0] i_last,
    input  logic                          i_contig,
    input  logic                          i_head_fault,
    input  logic                          i_known,
    input  logic        [            3:0] i_known_pos,
    input  logic                          i_late,
    input  logic                          i_late_high,
    input  logic                          i_exit_valid,
    input  logic                          i_exit_second,
    input  parcel_idx_t                   i_exit_parcel,
    input  ctrl_kind_e                    i_exit_kind,
    input  logic                          i_exit_loop,
    input  pc_t                           i_exit_target,
    input  pkt_addr_t                     i_exit_pkt,
    input  loop_stack_t                   i_lpred,
    input  logic                          i_lbuf_en,
    input  logic                          i_ecc_retry,
    input  logic                          i_ecc_fault,
    output fault_e                        o_fault,
    output pc_t                           o_next,
    output logic                          o_taken,
    output logic                          o_corrected,
    output logic                          o_btb_hit,
    output logic                          o_fix_valid,
    output restart_t                      o_fix,
    output logic                          o_btb_inval_valid,
    output pkt_addr_t                     o_btb_inval_pkt,
    output logic                          o_relocate,
    output logic                          o_kill_cut,
    output logic                          o_stop,
    output logic                          o_drop,
    output logic                          o_refetch,
    output logic                          o_wait_parked
);

  // Every packet sum in X is a parallel-prefix adder, so its carry takes five gate levels instead
  // of running through the address. The bundle address, its length and the exit target are all
  // registered, so each sum and each packet increment is ready early in the cycle.
  function automatic pkt_addr_t packet_add(pkt_addr_t a, pkt_addr_t b, logic carry_in);
    pkt_addr_t generate_bits;
    pkt_addr_t propagate_bits;
    pkt_addr_t carry_generate;
    pkt_addr_t carry_propagate;
    pkt_addr_t next_generate;
    pkt_addr_t next_propagate;
    generate_bits     = a & b;
    propagate_bits    = a ^ b;
    carry_generate    = generate_bits;
    carry_propagate   = propagate_bits;
    carry_generate[0] = generate_bits[0] || (propagate_bits[0] && carry_in);
    for (int span = 1; span < int'(PKT_W); span = span * 2) begin
      next_generate  = carry_generate;
      next_propagate = carry_propagate;
      for (int bit_index = span; bit_index < int'(PKT_W); bit_index++) begin
        next_generate[bit_index] = carry_generate[bit_index] ||
            (carry_propagate[bit_index] && carry_generate[bit_index-span]);
        next_propagate[bit_index] = carry_propagate[bit_index] && carry_propagate[bit_index-span];
      end
      carry_generate  = next_generate;
      carry_propagate = next_propagate;
    end
    return propagate_bits ^ {carry_generate[PKT_W-2:0], carry_in};
  endfunction

  header_t           header;
  slot_t             last_slot;
  logic              illegal;
  logic              faulted;
  pc_t               seq_next;
  pc_t               exit_pc;
  pc_t               direct_offset;
  pc_t               direct_target;

  // packets after the bundle's own and after the address following it, and the sums of a direct
  // target
  pkt_addr_t   [2:1] pc_packet;
  pkt_addr_t   [2:1] seq_packet;
  logic        [3:0] direct_low;
  pkt_addr_t         direct_base;
  pkt_addr_t         direct_step;
  pkt_addr_t         direct_save_sum;
  pkt_addr_t         direct_save_carry;
  pkt_addr_t   [3:0] direct_packet;
  pkt_addr_t         exit_second_pkt;
  pkt_addr_t         exit_third_pkt;
  logic              hinted;
  logic              is_wait;

  logic        [4:0] late_pos;
  logic        [4:0] exit_pos;
  logic              exit_found;
  logic              exit_inside;
  logic              exit_match;
  logic              false_hit;
  logic              refetch;
  logic              refetch_any;
  logic              fix_needed;

  // loops run from fetch
  loop_step_t        loop_step;
  logic              loop_target_match;
  loop_level_t       setup_level;
  loop_slot_t        setup_slot;
  logic        [3:0] setup_end_low;
  logic              loop_back;
  logic              loop_match;
  logic              loop_wrong;
  logic              setup_fix;
  logic              pop_fix;

  assign header = header_t'(i_parcels[0]);

  // last slot, which holds a transfer or loop setup
  assign last_slot = bundle_last_slot(i_parcels, i_len);

  // faults
  assign illegal = header_illegal(
      header, DECOMP_EN
  ) || ((header.ctrl == CTRL_LOOP) && (last_slot[31:27] != '0));
  // An ECC fault lies in a word before any faulted beat, so it wins over the fetch fault.
  assign faulted = !refetch_any && ((i_fetch_fault != FAULT_NONE) || i_ecc_fault || illegal);
  assign o_fault = refetch_any ? FAULT_NONE : i_ecc_fault ? FAULT_ECC :
                   (i_fetch_fault != FAULT_NONE) ? i_fetch_fault :
                   illegal ? FAULT_ILLEGAL : FAULT_NONE;

  // packet increments
  always_comb begin
    for (int step = 1; step < 3; step++) begin
      pc_packet[step]  = packet_add(i_pc[PC_W-1:3], PKT_W'(step), 1'b0);
      seq_packet[step] = packet_add(i_seq_next[PC_W-1:3], PKT_W'(step), 1'b0);
    end
  end

  // The address after the bundle is registered beside it in the aligner.
  assign seq_next = i_seq_next;
  assign exit_pc = seq_next - 1'b1;
  assign direct_offset = pc_t'({
    {(PC_W - XFER_OFFSET_W) {last_slot[XFER_OFFSET_W-1]}}, last_slot[XFER_OFFSET_W-1:0]
  });

  // direct target and the two packets after it
  // The packet sums with 2 and 3 added come from a carry-save step, so all four are formed side by
  // side and the carry out of the parcel index only picks among them.
  assign direct_low = {1'b0, i_pc[2:0]} + {1'b0, direct_offset[2:0]};
  assign direct_base = i_pc[PC_W-1:3];
  assign direct_step = direct_offset[PC_W-1:3];
  assign direct_save_sum = direct_base ^ direct_step ^ PKT_W'(2);
  assign direct_save_carry = {
    (direct_base[PKT_W-2:0] & direct_step[PKT_W-2:0]) |
        ((direct_base[PKT_W-2:0] ^ direct_step[PKT_W-2:0]) & (PKT_W - 1)'(2)),
    1'b0
  };
  assign direct_packet[0] = packet_add(direct_base, direct_step, 1'b0);
  assign direct_packet[1] = packet_add(direct_base, direct_step, 1'b1);
  assign direct_packet[2] = packet_add(direct_save_sum, direct_save_carry, 1'b0);
  assign direct_packet[3] = packet_add(direct_save_sum, direct_save_carry, 1'b1);
  assign direct_target = {direct_packet[direct_low[3]], direct_low[2:0]};

  // packets after the predicted exit's target
  assign exit_second_pkt = packet_add(i_exit_target[PC_W-1:3], PKT_W'(1), 1'b0);
  assign exit_third_pkt = packet_add(i_exit_target[PC_W-1:3], PKT_W'(2), 1'b0);

  // taken transfers found by predecode
  assign hinted = i_static_mode ? (header.hint && is_direct(
      header.ctrl
  )) : ((header.ctrl == CTRL_JUMP) || (header.ctrl == CTRL_CALL));
  assign is_wait = (header.wait_kind == WAIT_SLEEP) || (header.wait_kind == WAIT_FRAME);

  // predicted exit against the bundle's parcels
  assign late_pos = {1'b0, i_exit_second, i_exit_parcel} + (i_late_high ? 5'd8 : 5'd0);
  assign exit_pos = i_known ? {1'b0, i_known_pos} : late_pos;
  assign exit_found = i_known || (i_late && i_exit_valid && !late_pos[4]);
  assign exit_inside = exit_found && (exit_pos <= {1'b0, i_last});
  assign exit_match = exit_inside && (exit_pos == {1'b0, i_last}) &&
                      (i_exit_loop || (i_exit_kind == header.ctrl));
  assign false_hit = exit_inside && !exit_match;

  // loop-end check against the loop stack in fetch order
  // The FTG learns a loop from fetch only through a restart, so a setup with more than one run
  // restarts it at the loop start. A BTB exit cannot tell the FTG how many levels a transfer
  // leaves, so one that leaves any is corrected as well.
  assign loop_step = loop_end_step(i_lpred, seq_next);
  assign setup_slot = last_slot;
  assign setup_end_low = {1'b0, seq_next[2:0]} + {1'b0, setup_slot.length[2:0]};

  // The start and end of a setup come from the fast sums. The end is the address after the
  // bundle plus the body length, which is the bundle address plus body length and bundle length.
  always_comb begin
    setup_level = loop_setup_level(last_slot, i_pc, i_len, i_lbuf_en);
    setup_level.start = seq_next;
    setup_level.loop_end = {
      packet_add(seq_next[PC_W-1:3], PKT_W'(setup_slot.length[LOOP_LEN_W-1:3]), setup_end_low[3]),
      setup_end_low[2:0]
    };
  end
  assign loop_back = loop_step.back && (header.ctrl == CTRL_NONE);
  // The predicted target is compared with every level's start before the level is known.
  always_comb begin
    loop_target_match = 1'b0;
    for (int i = 0; i < LOOP_LEVELS; i++) begin
      if ((loop_step.back_level == 2'(i)) && (i_exit_target == i_lpred[i].start)) begin
        loop_target_match = 1'b1;
      end
    end
  end

  assign loop_match = exit_match && i_exit_loop && loop_back && loop_target_match;
  assign loop_wrong = (loop_back && !loop_match) || (exit_match && i_exit_loop && !loop_back);
  assign setup_fix = (header.ctrl == CTRL_LOOP) && setup_level.valid && !loop_last_run(
      setup_level.buffered, setup_level.count
  );
  assign pop_fix = exit_match && !i_exit_loop && (header.loop_pop != 2'd0) && i_lpred[0].valid;


  // A false hit whose bundle runs into a packet that does not follow its first one was cut from
  // the wrong bytes, so it is fetched again instead of delivered. Its fault and illegal checks saw
  // the wrong bytes too and are ignored.
  assign refetch = !i_head_fault && false_hit && i_last[3] && !i_contig;

  // A bundle with an ECC error in a word it uses is fetched again in the same way. Its bytes may
  // be wrong, so it neither moves the aligner to an exit nor removes a BTB entry.
  assign refetch_any = refetch || i_ecc_retry;

  // The two packets after each possible target are formed beside the target itself, so the FTG
  // takes a correction without an adder behind the select.
  pkt_addr_t next_second;
  pkt_addr_t next_third;

  always_comb begin
    o_next      = seq_next;
    next_second = seq_packet[1];
    next_third  = seq_packet[2];
    o_taken     = 1'b0;
    o_btb_hit   = 1'b0;
    if (loop_back) begin
      o_next      = loop_step.target;
      next_second = loop_step.target_second;
      next_third  = loop_step.target_third;
      o_taken     = 1'b1;
    end else if (exit_match && !i_exit_loop) begin
      o_next      = i_exit_target;
      next_second = exit_second_pkt;
      next_third  = exit_third_pkt;
      o_taken     = 1'b1;
      o_btb_hit   = 1'b1;
    end else if (hinted) begin
      o_next      = direct_target;
      next_second = direct_packet[2'(direct_low[3])+2'd1];
      next_third  = direct_packet[2'(direct_low[3])+2'd2];
      o_taken     = 1'b1;
    end
  end

  assign fix_needed = false_hit || (!exit_match && hinted) || is_wait || loop_wrong || setup_fix ||
      pop_fix;

  // actions of the first X cycle
  assign o_corrected = !faulted && (fix_needed || refetch_any);
  assign o_fix_valid = i_first && o_corrected;
  assign o_relocate = i_first && !faulted && exit_match && !fix_needed && !i_ecc_retry;
  assign o_kill_cut = i_first && (faulted || fix_needed || exit_match || i_ecc_retry);
  assign o_stop = i_first && faulted;
  assign o_drop = i_first && refetch_any;
  assign o_refetch = refetch;

  // a wait bundle that parked the front end in its first X cycle
  assign o_wait_parked = !i_first && is_wait && !faulted;

  assign o_btb_inval_valid = i_first && !faulted && false_hit && !i_exit_loop && !i_ecc_retry;
  assign o_btb_inval_pkt = i_exit_pkt + pkt_addr_t'(!i_known && i_exit_second);

  always_comb begin
    o_fix = '0;
    o_fix.target = refetch_any ? i_pc : o_next;
    o_fix.target_second = refetch_any ? pc_packet[1] : next_second;
    o_fix.target_third = refetch_any ? pc_packet[2] : next_third;
    o_fix.park = is_wait && !refetch_any;
    o_fix.keep_live = 1'b0;
    o_fix.ckpt = i_ckpt;
    o_fix.ckpt.lpred = refetch_any ? i_lpred : loop_bundle_effect(
        i_lpred, header.ctrl, header.loop_pop, setup_level, loop_step.after, o_taken);
    o_fix.apply = !refetch_any && !i_static_mode;
    o_fix.kind = refetch_any ? CTRL_NONE : header.ctrl;
    o_fix.taken = !refetch_any && o_taken;
    o_fix.pc = i_pc;
    o_fix.seq_next = seq_next;
    o_fix.exit_pc = exit_pc;
    o_fix.lstack = '0;
  end

  logic unused_setup;
  assign unused_setup = ^{setup_level, setup_slot};

endmodule
