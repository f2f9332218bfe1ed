// Fetch target queue
//
// The queue holds up to eight predicted 32-byte blocks between the FTG's T register and the
// fetch buffer. A block is allocated from T and gets its prediction one cycle later, and the fetch
// pointer offers the next two packets of the stream to the TCM read, taking them from the T block
// itself when the queue runs dry. An entry stays until the fetch buffer holds none of its packets,
// because the aligner reads its checkpoint and prediction while it cuts bundles.
module gsi_ftq
  import gsi_pkg::*;
#(
    localparam int unsigned PTR_W = FTQ_IDX_W + 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_flush,
    input  logic                               i_fix_valid,
    input  logic        [PTR_W-1:0]            i_fix_ptr,
    input  logic                               i_t_valid,
    input  logic                               i_t_loaded,
    input  block_t                             i_t_block,
    input  logic                               i_t_kill,
    output logic                               o_t_ready,
    input  logic                               i_pred_valid,
    input  block_pred_t                        i_pred,
    output logic        [      1:0]            o_cand_valid,
    output logic        [      1:0]            o_cand_from_t,
    output pkt_addr_t   [      1:0]            o_cand_pkt,
    output pkt_attr_t   [      1:0]            o_cand_attr,
    output parcel_idx_t [      1:0]            o_cand_entry,
    output logic        [      1:0]            o_cand_part,
    output logic        [      1:0][PTR_W-1:0] o_cand_ptr,
    output logic                               o_cand_consecutive,
    output pkt_addr_t                          o_lookup_next,
    output logic                               o_t_killed,
    input  logic        [      1:0]            i_issue_count,
    input  logic                               i_oldest_valid,
    input  logic        [PTR_W-1:0]            i_oldest_ptr,
    input  logic        [      1:0][PTR_W-1:0] i_read_ptr,
    output pred_ckpt_t                         o_read_ckpt,
    output logic        [      1:0]            o_read_pred_valid,
    output block_pred_t [      1:0]            o_read_pred,
    output logic                               o_fill_valid,
    output logic        [PTR_W-1:0]            o_fill_ptr,
    output logic                               o_front_valid,
    output pred_ckpt_t                         o_front_ckpt
);

  typedef logic [PTR_W-1:0] ptr_t;

  // entries
  block_t      [FTQ_DEPTH-1:0] blocks_r;
  block_pred_t [FTQ_DEPTH-1:0] preds_r;
  logic        [FTQ_DEPTH-1:0] pred_valid_r;
  logic        [FTQ_DEPTH-1:0] pred_valid_nxt;

  // Each entry also keeps the addresses of its second packet and of the packet after the block,
  // and whether it follows the block before it, so that no adder sits between the queue and the
  // TCM address or the cache lookup.
  pkt_addr_t   [FTQ_DEPTH-1:0] second_pkt_r;
  pkt_addr_t   [FTQ_DEPTH-1:0] after_pkt_r;
  logic        [FTQ_DEPTH-1:0] follows_r;
  pkt_addr_t                   last_second_pkt_r;
  pkt_addr_t                   last_after_pkt_r;
  logic                        t_follows_first;
  logic                        t_follows_second;

  // pointers
  ptr_t                        head_r;
  ptr_t                        head_nxt;
  ptr_t                        tail_r;
  ptr_t                        tail_nxt;
  ptr_t                        fetch_r;
  ptr_t                        fetch_nxt;
  logic                        fetch_part_r;
  logic                        fetch_part_nxt;
  logic                        fresh_valid_r;
  logic                        fresh_valid_nxt;
  ptr_t                        fresh_ptr_r;

  ptr_t                        count;
  logic                        full;
  logic                        t_offer;
  logic                        t_offer_early;
  logic                        alloc;
  logic                        waiting;
  logic                        waiting_r;
  logic                        next_waiting_r;
  logic                        fill;
  ptr_t                        fetch_next_ptr;
  ptr_t                        fetch_after_ptr;
  ftq_idx_t                    first_idx;
  logic                        first_second;
  logic                        next_second;
  logic                        next_waiting;

  // One-hot copy of the fetch index. The candidate reads select with it directly, so no index
  // decode sits between the fetch pointer and the cache tag compare.
  logic        [FTQ_DEPTH-1:0] first_sel_r;
  logic        [FTQ_DEPTH-1:0] next_sel;
  logic        [FTQ_DEPTH-1:0] first_sel_nxt;
  ftq_idx_t                    restart_load;

  // entries at the fetch position and the one after it
  block_t                      first_block;
  pkt_addr_t                   first_second_pkt;
  pkt_addr_t                   first_after_pkt;
  block_pred_t                 first_pred;
  logic                        first_pred_valid;
  block_t                      next_block;
  block_pred_t                 next_pred;
  logic                        next_pred_valid;
  logic                        next_follows;

  // positions after the first and the second candidate
  ptr_t                        after0_ptr;
  logic                        after0_part;
  ptr_t                        after1_ptr;
  logic                        after1_part;

  // next fetch position for every issue count, with the T block allocated or not
  logic        [          2:0] read_from_t;
  ptr_t        [          2:0] moved_ptr;
  logic        [          2:0] moved_part;
  ptr_t        [          1:0] tail_step;
  logic                        second_skip;
  ptr_t                        step_ptr          [2][3];
  logic                        step_part         [2][3];
  logic                        step_waiting      [2][3];
  logic                        step_next_waiting [2][3];
  logic        [FTQ_DEPTH-1:0] step_sel          [2][3];
  logic        [          2:0] issued_pick;
  logic                        fetch_waiting_nxt;
  logic                        next_waiting_nxt;

  function automatic logic needs_second(logic valid, logic exit_valid, logic exit_second);
    return !(valid && exit_valid && !exit_second);
  endfunction

  // occupancy
  assign count = tail_r - head_r;
  assign full = count[PTR_W-1];
  assign o_t_ready = !full;
  assign t_offer = i_t_valid && !full;

  // While blocks wait in the queue the FTG is never parked, so the T block's offer there can use
  // the registered T valid and stays off the wake path.
  assign t_offer_early = i_t_loaded && !full;
  // A kill only concerns the block after the one allocated in the previous cycle.
  assign o_t_killed = i_t_kill && fresh_valid_r;
  assign alloc = t_offer && !o_t_killed;
  assign waiting = waiting_r;
  assign fill = i_pred_valid && fresh_valid_r;

  // fetch candidates
  assign fetch_next_ptr = fetch_r + 1'b1;
  assign first_idx = fetch_r[FTQ_IDX_W-1:0];
  assign fetch_after_ptr = fetch_r + ptr_t'(2);
  assign next_sel = {first_sel_r[FTQ_DEPTH-2:0], first_sel_r[FTQ_DEPTH-1]};

  always_comb begin
    first_block      = '0;
    first_second_pkt = '0;
    first_after_pkt  = '0;
    first_pred       = '0;
    first_pred_valid = 1'b0;
    next_block       = '0;
    next_pred        = '0;
    next_pred_valid  = 1'b0;
    next_follows     = 1'b0;
    for (int i = 0; i < FTQ_DEPTH; i++) begin
      if (first_sel_r[i]) begin
        first_block      = first_block | blocks_r[i];
        first_second_pkt = first_second_pkt | second_pkt_r[i];
        first_after_pkt  = first_after_pkt | after_pkt_r[i];
        first_pred       = first_pred | preds_r[i];
        first_pred_valid = first_pred_valid | pred_valid_r[i];
      end
      if (next_sel[i]) begin
        next_block      = next_block | blocks_r[i];
        next_pred       = next_pred | preds_r[i];
        next_pred_valid = next_pred_valid | pred_valid_r[i];
        next_follows    = next_follows | follows_r[i];
      end
    end
  end

  assign first_second = !fetch_part_r && needs_second(
      first_pred_valid, first_pred.exit_valid, first_pred.exit_second
  );
  assign next_second = needs_second(next_pred_valid, next_pred.exit_valid, next_pred.exit_second);
  assign next_waiting = next_waiting_r;
  assign t_follows_first = i_t_block.pkt == last_second_pkt_r;
  assign t_follows_second = i_t_block.pkt == last_after_pkt_r;

  always_comb begin
    o_cand_valid  = '0;
    o_cand_from_t = '0;
    o_cand_pkt    = '0;
    o_cand_attr   = '0;
    o_cand_entry  = '0;
    o_cand_part   = '0;
    o_cand_ptr    = '0;
    o_cand_consecutive = 1'b0;

    if (waiting) begin
      // first packet from the queue
      o_cand_valid[0] = 1'b1;
      o_cand_pkt[0]   = fetch_part_r ? first_second_pkt : first_block.pkt;
      o_cand_attr[0]  = first_block.attr[fetch_part_r];
      o_cand_entry[0] = fetch_part_r ? '0 : first_block.entry;
      o_cand_part[0]  = fetch_part_r;
      o_cand_ptr[0]   = fetch_r;

      // second packet: same block, next queued block, or the T block
      if (first_second) begin
        o_cand_valid[1]    = 1'b1;
        o_cand_pkt[1]      = first_second_pkt;
        o_cand_attr[1]     = first_block.attr[1];
        o_cand_consecutive = 1'b1;
        o_cand_part[1]     = 1'b1;
        o_cand_ptr[1]      = fetch_r;
      end else if (next_waiting) begin
        o_cand_valid[1] = 1'b1;
        o_cand_pkt[1] = next_block.pkt;
        o_cand_attr[1] = next_block.attr[0];
        o_cand_entry[1] = next_block.entry;
        o_cand_ptr[1] = fetch_next_ptr;
        o_cand_consecutive = fetch_part_r ? next_follows : (next_block.pkt == first_second_pkt);
      end else if (t_offer_early) begin
        o_cand_valid[1]    = 1'b1;
        o_cand_from_t[1]   = 1'b1;
        o_cand_pkt[1]      = i_t_block.pkt;
        o_cand_attr[1]     = i_t_block.attr[0];
        o_cand_entry[1]    = i_t_block.entry;
        o_cand_ptr[1]      = tail_r;
        o_cand_consecutive = fetch_part_r ? t_follows_second : t_follows_first;
      end
    end else begin
      // The packet address does not wait for t_offer, which a wake makes late.
      o_cand_pkt[0] = i_t_block.pkt;
      o_cand_pkt[1] = i_t_block.pkt + 1'b1;
      o_cand_attr   = i_t_block.attr;
      o_cand_valid[1]    = t_offer_early;
      o_cand_consecutive = 1'b1;
    end

    if (!waiting && t_offer) begin
      // nothing queued: the T block is read in its own cycle
      o_cand_valid[0]    = 1'b1;
      o_cand_from_t      = 2'b11;
      o_cand_entry[0]    = i_t_block.entry;
      o_cand_part[1]     = 1'b1;
      o_cand_ptr[0]      = tail_r;
      o_cand_ptr[1]      = tail_r;
      o_cand_consecutive = 1'b1;
    end
  end

  // Positions after the first and the second candidate. They count only when a packet is read,
  // and with nothing queued a packet is read only when T offers its block, so they are worked out
  // for an offered T block and do not wait for i_t_valid.
  always_comb begin
    after0_ptr  = tail_r;
    after0_part = 1'b1;
    after1_ptr  = tail_r + 1'b1;
    after1_part = 1'b0;
    if (waiting) begin
      after0_ptr  = first_second ? fetch_r : fetch_next_ptr;
      after0_part = first_second;
      after1_ptr  = fetch_r;
      after1_part = fetch_part_r;
      if (first_second) begin
        after1_ptr  = fetch_next_ptr;
        after1_part = 1'b0;
      end else if (next_waiting) begin
        after1_ptr  = next_second ? fetch_next_ptr : fetch_after_ptr;
        after1_part = next_second;
      end else if (t_offer_early) begin
        after1_ptr  = tail_r;
        after1_part = 1'b1;
      end
    end
  end

  // The cache looks up a second packet only when it directly follows the first, so its address
  // is taken from the first one's entry. This keeps the prediction's choice of the second
  // candidate off the tag compare.
  assign o_lookup_next = !waiting ? i_t_block.pkt + 1'b1 :
                         fetch_part_r ? first_after_pkt : first_second_pkt;

  // fetch pointer
  // The issue count and the allocation both arrive behind i_t_valid, which a wake makes late. The
  // next pointer, its one-hot copy and the waiting flags are therefore formed for each count and
  // for the T block allocated or not, and the late signals only pick among them.

  // T packets among the first one and two candidates, for an offered T block
  assign read_from_t[0] = 1'b0;
  assign read_from_t[1] = !waiting;
  assign read_from_t[2] = !waiting || (!first_second && !next_waiting && t_offer_early);

  assign moved_ptr[0] = fetch_r;
  assign moved_part[0] = fetch_part_r;
  assign moved_ptr[1] = after0_ptr;
  assign moved_part[1] = after0_part;
  assign moved_ptr[2] = after1_ptr;
  assign moved_part[2] = after1_part;

  assign tail_step[0] = tail_r;
  assign tail_step[1] = tail_r + 1'b1;
  assign second_skip = fill && i_pred.exit_valid && !i_pred.exit_second;

  always_comb begin
    for (int allocated = 0; allocated < 2; allocated++) begin
      for (int issued = 0; issued < 3; issued++) begin
        step_ptr[allocated][issued]  = moved_ptr[issued];
        step_part[allocated][issued] = moved_part[issued];

        // A killed T block was read but never allocated, so the pointer stops at the tail.
        if (read_from_t[issued] && (allocated == 0)) begin
          step_ptr[allocated][issued]  = tail_r;
          step_part[allocated][issued] = 1'b0;
        end

        // The prediction can show that the second packet is not needed after all.
        if (second_skip && (step_ptr[allocated][issued] == fresh_ptr_r) &&
            step_part[allocated][issued]) begin
          step_ptr[allocated][issued]  = fresh_ptr_r + 1'b1;
          step_part[allocated][issued] = 1'b0;
        end

        step_waiting[allocated][issued] = step_ptr[allocated][issued] != tail_step[allocated];
        step_next_waiting[allocated][issued] =
            (step_ptr[allocated][issued] + 1'b1) != tail_step[allocated];
        step_sel[allocated][issued] = FTQ_DEPTH'(1) << step_ptr[allocated][issued][FTQ_IDX_W-1:0];
      end
    end
  end

  always_comb begin
    case (i_issue_count)
      2'd1:    issued_pick = 3'b010;
      2'd2:    issued_pick = 3'b100;
      default: issued_pick = 3'b001;
    endcase
    fetch_nxt         = '0;
    fetch_part_nxt    = 1'b0;
    fetch_waiting_nxt = 1'b0;
    next_waiting_nxt  = 1'b0;
    first_sel_nxt     = '0;
    for (int issued = 0; issued < 3; issued++) begin
      if (issued_pick[issued]) begin
        fetch_nxt         = fetch_nxt | step_ptr[alloc][issued];
        fetch_part_nxt    = fetch_part_nxt | step_part[alloc][issued];
        fetch_waiting_nxt = fetch_waiting_nxt | step_waiting[alloc][issued];
        next_waiting_nxt  = next_waiting_nxt | step_next_waiting[alloc][issued];
        first_sel_nxt     = first_sel_nxt | step_sel[alloc][issued];
      end
    end
  end

  // oldest block still held by the fetch buffer
  always_comb begin
    if (i_oldest_valid) begin
      head_nxt = i_oldest_ptr;
    end else if (waiting) begin
      head_nxt = fetch_r;
    end else begin
      head_nxt = tail_r;
    end
  end

  assign tail_nxt = tail_step[alloc];

  always_comb begin
    pred_valid_nxt = pred_valid_r;
    if (alloc) begin
      pred_valid_nxt[tail_r[FTQ_IDX_W-1:0]] = 1'b0;
    end
    if (fill) begin
      pred_valid_nxt[fresh_ptr_r[FTQ_IDX_W-1:0]] = 1'b1;
    end
  end

  assign fresh_valid_nxt = alloc && !i_flush && !i_fix_valid;

  always_comb begin
    restart_load = tail_r[FTQ_IDX_W-1:0];
    if (!i_flush) begin
      restart_load = i_fix_ptr[FTQ_IDX_W-1:0] + 1'b1;
    end
  end

  // The pointer compares for blocks waiting at and after the fetch position are registered, to
  // keep them off the candidate select.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r      <= 1'b0;
      next_waiting_r <= 1'b1;
    end else if (i_flush || i_fix_valid) begin
      waiting_r      <= 1'b0;
      next_waiting_r <= 1'b1;
    end else begin
      waiting_r      <= fetch_waiting_nxt;
      next_waiting_r <= next_waiting_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_sel_r <= FTQ_DEPTH'(1);
    end else if (i_flush || i_fix_valid) begin
      first_sel_r <= FTQ_DEPTH'(1) << restart_load;
    end else begin
      first_sel_r <= first_sel_nxt;
    end
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r        <= '0;
      tail_r        <= '0;
      fetch_r       <= '0;
      fetch_part_r  <= 1'b0;
      fresh_valid_r <= 1'b0;
      pred_valid_r  <= '0;
    end else if (i_flush) begin
      head_r        <= tail_r;
      fetch_r       <= tail_r;
      fetch_part_r  <= 1'b0;
      fresh_valid_r <= 1'b0;
      pred_valid_r  <= pred_valid_nxt;
    end else if (i_fix_valid) begin
      // partial flush: every block younger than the correcting bundle's last one is dropped
      head_r        <= i_fix_ptr + 1'b1;
      tail_r        <= i_fix_ptr + 1'b1;
      fetch_r       <= i_fix_ptr + 1'b1;
      fetch_part_r  <= 1'b0;
      fresh_valid_r <= 1'b0;
      pred_valid_r  <= pred_valid_nxt;
    end else begin
      head_r        <= head_nxt;
      tail_r        <= tail_nxt;
      fetch_r       <= fetch_nxt;
      fetch_part_r  <= fetch_part_nxt;
      fresh_valid_r <= fresh_valid_nxt;
      pred_valid_r  <= pred_valid_nxt;
    end
  end

  // entry data
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      blocks_r[tail_r[FTQ_IDX_W-1:0]]     <= i_t_block;
      second_pkt_r[tail_r[FTQ_IDX_W-1:0]] <= i_t_block.pkt + 1'b1;
      after_pkt_r[tail_r[FTQ_IDX_W-1:0]]  <= i_t_block.pkt + pkt_addr_t'(2);
      follows_r[tail_r[FTQ_IDX_W-1:0]]    <= t_follows_second;
      last_second_pkt_r                   <= i_t_block.pkt + 1'b1;
      last_after_pkt_r                    <= i_t_block.pkt + pkt_addr_t'(2);
    end
    if (fill) begin
      preds_r[fresh_ptr_r[FTQ_IDX_W-1:0]] <= i_pred;
    end
    fresh_ptr_r <= tail_r;
  end

  // read ports for the aligner
  assign o_read_ckpt = blocks_r[i_read_ptr[0][FTQ_IDX_W-1:0]].ckpt;
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      o_read_pred_valid[port] = pred_valid_r[i_read_ptr[port][FTQ_IDX_W-1:0]];
      o_read_pred[port]       = preds_r[i_read_ptr[port][FTQ_IDX_W-1:0]];
    end
  end
  assign o_fill_valid = fill && !i_flush && !i_fix_valid;
  assign o_fill_ptr = fresh_ptr_r;

  // oldest block not yet cut, for a redirect with nothing unresolved
  assign o_front_valid = i_oldest_valid || waiting;
  assign o_front_ckpt = blocks_r[i_oldest_valid?i_oldest_ptr[FTQ_IDX_W-1:0] : first_idx].ckpt;

  // assertions
`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= ptr_t'(FTQ_DEPTH));
  a_fetch_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fetch_r - head_r) <= count);
  a_no_alloc_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full |-> !alloc);
  a_head_moves_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_flush && !i_fix_valid) |-> (head_nxt - head_r) <= count);
  a_issue_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue_count != 2'd0) |-> o_cand_valid[0]);
  a_issue_two_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue_count == 2'd2) |-> o_cand_valid[1]);
  a_queued_means_unparked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (waiting && i_t_loaded) |-> i_t_valid);
  a_issue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_count != 2'd3);
  a_pred_follows_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fresh_valid_r && !i_flush && !i_fix_valid) |-> i_pred_valid);
  a_waiting_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (waiting_r == (fetch_r != tail_r)) && (next_waiting_r == (fetch_next_ptr != tail_r)));
  a_first_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    first_sel_r == (FTQ_DEPTH'(1) << first_idx));
  a_lookup_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cand_valid[1] && o_cand_consecutive) |-> (o_lookup_next == o_cand_pkt[1]));
  a_fix_ptr_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fix_valid && !i_flush) |-> (i_fix_ptr - head_r) < count);

  // block start order
  // Every block keeps its allocation number, and the blocks whose first packet is read must come
  // up in that order. A flush skips every block not started, and a correction starts a new
  // numbering. The proof is dv/formal/ftq.sby.
  logic [7:0] alloc_seq_r;
  logic [7:0] start_seq_r;
  logic [7:0] entry_seq_r [FTQ_DEPTH];
  logic [1:0] seq_start;
  logic [7:0] seq_lane    [        2];

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      seq_start[lane] = (2'(lane) < i_issue_count) && !o_cand_part[lane] && !i_flush &&
          !i_fix_valid && !(o_cand_from_t[lane] && !alloc);
      seq_lane[lane] = o_cand_from_t[lane] ? alloc_seq_r :
          entry_seq_r[o_cand_ptr[lane][FTQ_IDX_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_seq_r <= '0;
      start_seq_r <= '0;
    end else if (i_flush) begin
      start_seq_r <= alloc_seq_r;
    end else if (i_fix_valid) begin
      alloc_seq_r <= alloc_seq_r + 8'd2;
      start_seq_r <= alloc_seq_r + 8'd2;
    end else begin
      alloc_seq_r <= alloc_seq_r + 8'(alloc);
      start_seq_r <= start_seq_r + 8'(seq_start[0]) + 8'(seq_start[1]);
    end
    if (alloc) entry_seq_r[tail_r[FTQ_IDX_W-1:0]] <= alloc_seq_r;
  end

  a_start_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_start[0] |-> (seq_lane[0] == start_seq_r));
  a_second_start_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_start[1] |-> (seq_lane[1] == start_seq_r + 8'(seq_start[0])));
  a_start_not_past_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (seq_start[0] && !o_cand_from_t[0]) |-> (start_seq_r != alloc_seq_r));
`endif

endmodule
