// Fetch target queue: blocks start in allocation order, once each, and a flush or a front-end
// correction drops every block that has not started
module ftq_order
  import gsi_pkg::*;
#(
    localparam int unsigned PTR_W = FTQ_IDX_W + 1
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_flush,
    input logic                                i_fix_valid,
    input logic               [       PTR_W-1:0] i_fix_ptr,
    input logic                                i_t_valid,
    input block_t                              i_t_block,
    input logic                                i_t_kill,
    input logic                                i_pred_valid,
    input block_pred_t                         i_pred,
    input logic               [             1:0] i_issue_count,
    input logic               [             1:0] i_consume,
    input logic               [             1:0][PTR_W-1:0] i_read_ptr,
    input logic                                i_pick
);

  typedef logic [PTR_W-1:0] ptr_t;

  localparam int unsigned HELD = 4;

  logic                       t_ready;
  logic        [1:0]          cand_valid;
  logic        [1:0]          cand_from_t;
  pkt_addr_t   [1:0]          cand_pkt;
  pkt_attr_t   [1:0]          cand_attr;
  parcel_idx_t [1:0]          cand_entry;
  logic        [1:0]          cand_part;
  logic        [1:0][PTR_W-1:0] cand_ptr;
  logic                       cand_consecutive;
  logic                       t_killed;
  pred_ckpt_t                 read_ckpt;
  logic        [1:0]          read_pred_valid;
  block_pred_t [1:0]          read_pred;
  logic                       fill_valid;
  ptr_t                       fill_ptr;
  logic                       front_valid;
  pred_ckpt_t                 front_ckpt;
  logic                       oldest_valid;
  ptr_t                       oldest_ptr;

  gsi_ftq u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_fix_valid       (i_fix_valid),
      .i_fix_ptr         (i_fix_ptr),
      .i_t_valid         (i_t_valid),
      .i_t_loaded        (i_t_valid),
      .i_t_block         (i_t_block),
      .i_t_kill          (i_t_kill),
      .o_t_ready         (t_ready),
      .i_pred_valid      (i_pred_valid),
      .i_pred            (i_pred),
      .o_cand_valid      (cand_valid),
      .o_cand_from_t     (cand_from_t),
      .o_cand_pkt        (cand_pkt),
      .o_cand_attr       (cand_attr),
      .o_cand_entry      (cand_entry),
      .o_cand_part       (cand_part),
      .o_cand_ptr        (cand_ptr),
      .o_cand_consecutive(cand_consecutive),
      .o_t_killed        (t_killed),
      .i_issue_count     (i_issue_count),
      .i_oldest_valid    (oldest_valid),
      .i_oldest_ptr      (oldest_ptr),
      .i_read_ptr        (i_read_ptr),
      .o_read_ckpt       (read_ckpt),
      .o_read_pred_valid (read_pred_valid),
      .o_read_pred       (read_pred),
      .o_fill_valid      (fill_valid),
      .o_fill_ptr        (fill_ptr),
      .o_front_valid     (front_valid),
      .o_front_ckpt      (front_ckpt)
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  logic restart;

  assign restart = i_flush || i_fix_valid;

  // Fetch buffer model: the packets read and not yet consumed, oldest first, with their blocks.
  // It answers the queue's oldest-block request and limits each read to the free room, as the
  // aligner does.
  ptr_t [HELD-1:0] held_ptr_r;
  logic [2:0]      held_count_r;
  ptr_t [1:0]      consumed_ptr_r;
  logic [1:0]      consumed_valid_r;
  logic [1:0]      landing;
  ptr_t [HELD+1:0] queue_next;
  logic [2:0]      held_next;

  assign oldest_valid = held_count_r != 3'd0;
  assign oldest_ptr   = held_ptr_r[0];

  // Packets read in the cycle of a restart, and T blocks read and killed in one cycle, never land.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      landing[lane] = (2'(lane) < i_issue_count) && !restart && !(cand_from_t[lane] && t_killed);
    end
  end

  always_comb begin
    queue_next = '0;
    for (int slot = 0; slot < HELD; slot++) begin
      queue_next[slot] = (slot + int'(i_consume) < HELD) ? held_ptr_r[slot+int'(i_consume)] : '0;
    end
    held_next = held_count_r - 3'(i_consume);
    for (int lane = 0; lane < 2; lane++) begin
      if (landing[lane]) begin
        queue_next[held_next] = cand_ptr[lane];
        held_next = held_next + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      held_count_r     <= '0;
      consumed_valid_r <= '0;
    end else begin
      held_count_r     <= held_next;
      held_ptr_r       <= queue_next[HELD-1:0];
      consumed_valid_r <= {i_consume == 2'd2, i_consume != 2'd0};
    end
    consumed_ptr_r <= held_ptr_r[1:0];
  end

  // the correcting bundle ends in a block still held, or in one consumed in the cycle before
  logic fix_held;

  always_comb begin
    fix_held = 1'b0;
    for (int slot = 0; slot < HELD; slot++) begin
      if ((3'(slot) < held_count_r) && (held_ptr_r[slot] == i_fix_ptr)) fix_held = 1'b1;
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (consumed_valid_r[slot] && (consumed_ptr_r[slot] == i_fix_ptr)) fix_held = 1'b1;
    end
  end

  // block pointers as the queue numbers them
  ptr_t tail_r;
  ptr_t start_r;
  logic fresh_r;
  logic kill_now;
  logic alloc;

  assign kill_now = i_t_kill && fresh_r;
  assign alloc    = i_t_valid && t_ready && !kill_now;

  // FTG, fetch and aligner as the fetch side drives them
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (i_issue_count != 2'd3);
    if (i_issue_count != 2'd0) assume (cand_valid[0]);
    if (i_issue_count == 2'd2) assume (cand_valid[1]);
    assume ({1'b0, i_issue_count} <= 3'(HELD) - held_count_r);
    assume ({1'b0, i_consume} <= held_count_r);
    assume (i_consume != 2'd3);
    if (i_fix_valid) assume (fix_held);
    if (fresh_r && !restart) assume (i_pred_valid);
  end

  // One tracked block, picked freely at its allocation, carries a set tag bit in its packet
  // address, and every other block has it clear. The queue never looks at the bit, and bit 0
  // keeps the adder for the second packet out of the proof.
  localparam int unsigned TAG = 0;

  logic picked_r;
  logic tracked_r;
  logic started_r;
  logic [3:0] ahead_r;
  ptr_t tracked_ptr_r;
  logic pick;
  logic tracked_held;

  assign pick = alloc && i_pick && !picked_r;

  always_comb begin
    assume (i_t_block.pkt[TAG] == pick);
  end

  always_comb begin
    tracked_held = 1'b0;
    for (int slot = 0; slot < HELD; slot++) begin
      if ((3'(slot) < held_count_r) && (held_ptr_r[slot] == tracked_ptr_r)) tracked_held = 1'b1;
    end
  end

  // block starts among the packets read this cycle, the tracked block's own included
  logic       tracking;
  logic [1:0] is_start;
  logic [1:0] expect_tag;
  ptr_t [1:0] expect_ptr;
  ptr_t [1:0] expect_part_ptr;
  logic [3:0] ahead_next;
  ptr_t       start_next;
  logic       started_next;

  assign tracking = tracked_r || pick;

  always_comb begin
    ahead_next   = pick ? 4'(tail_r - start_r) : ahead_r;
    start_next   = start_r;
    started_next = pick ? 1'b0 : started_r;
    for (int lane = 0; lane < 2; lane++) begin
      is_start[lane]   = landing[lane] && !cand_part[lane];
      expect_tag[lane] = 1'b0;
      expect_ptr[lane] = start_next;
      expect_part_ptr[lane] = start_next - 1'b1;
      if (is_start[lane]) begin
        expect_tag[lane] = tracking && !started_next && (ahead_next == '0);
        if (expect_tag[lane]) begin
          started_next = 1'b1;
        end else if (tracking && !started_next) begin
          ahead_next = ahead_next - 1'b1;
        end
        start_next = start_next + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r    <= '0;
      start_r   <= '0;
      fresh_r   <= 1'b0;
      picked_r  <= 1'b0;
      tracked_r <= 1'b0;
    end else begin
      if (pick) picked_r <= 1'b1;
      fresh_r <= alloc && !restart;
      if (i_flush) begin
        start_r   <= tail_r;
        tracked_r <= 1'b0;
      end else if (i_fix_valid) begin
        tail_r    <= i_fix_ptr + 1'b1;
        start_r   <= i_fix_ptr + 1'b1;
        tracked_r <= 1'b0;
      end else begin
        tail_r    <= tail_r + ptr_t'(alloc);
        start_r   <= start_next;
        ahead_r   <= ahead_next;
        started_r <= started_next;
        tracked_r <= tracking && !(started_r && !tracked_held && !pick);
        if (pick) tracked_ptr_r <= tail_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (t_killed == kill_now);
      for (int lane = 0; lane < 2; lane++) begin
        if (is_start[lane]) begin
          assert (cand_pkt[lane][TAG] == expect_tag[lane]);
          assert (cand_ptr[lane] == expect_ptr[lane]);
        end
        if (landing[lane] && cand_part[lane]) begin
          assert (cand_ptr[lane] == expect_part_ptr[lane]);
        end
      end
    end
  end

  // The queue's own pointers and entries match the model, which makes the checks above inductive.
  ptr_t dut_count;

  assign dut_count = u_dut.tail_r - u_dut.head_r;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (u_dut.tail_r == tail_r);
      assert (u_dut.fresh_valid_r == fresh_r);
      if (fresh_r) assert (u_dut.fresh_ptr_r == tail_r - 1'b1);
      assert (u_dut.fetch_part_r ? (u_dut.fetch_r + 1'b1 == start_r) : (u_dut.fetch_r == start_r));
      assert (u_dut.waiting_r == (u_dut.fetch_r != u_dut.tail_r));
      assert (u_dut.next_waiting_r == (u_dut.fetch_r + 1'b1 != u_dut.tail_r));
      assert (u_dut.first_sel_r == (FTQ_DEPTH'(1) << u_dut.fetch_r[FTQ_IDX_W-1:0]));
      assert (dut_count <= ptr_t'(FTQ_DEPTH));
      assert (ptr_t'(start_r - u_dut.head_r) <= dut_count);
      assert (ptr_t'(u_dut.fetch_r - u_dut.head_r) <= dut_count);
      assert (!tracked_r || picked_r);
      if (tracked_r && !started_r) begin
        assert (ptr_t'(tracked_ptr_r - start_r) == ptr_t'(ahead_r));
        assert (ptr_t'(tracked_ptr_r - start_r) < ptr_t'(tail_r - start_r));
      end
      if (tracked_r && started_r) assert (ptr_t'(tracked_ptr_r - u_dut.head_r) < ptr_t'(start_r - u_dut.head_r));
      assert (held_count_r <= 3'(HELD));
      for (int slot = 0; slot < 2; slot++) begin
        if (consumed_valid_r[slot]) begin
          assert (ptr_t'(consumed_ptr_r[slot] - u_dut.head_r) < ptr_t'(start_r - u_dut.head_r));
        end
      end
      for (int slot = 0; slot < HELD; slot++) begin
        if (3'(slot) < held_count_r) begin
          assert (ptr_t'(held_ptr_r[slot] - u_dut.head_r) < ptr_t'(start_r - u_dut.head_r));
          if (slot > 0) begin
            assert (ptr_t'(held_ptr_r[slot-1] - u_dut.head_r) <= ptr_t'(held_ptr_r[slot] - u_dut.head_r));
          end
        end
      end
    end
  end

  for (genvar slot = 0; slot < FTQ_DEPTH; slot++) begin : g_slot
    ftq_idx_t offset;
    ptr_t     entry_ptr;
    assign offset    = ftq_idx_t'(slot) - u_dut.head_r[FTQ_IDX_W-1:0];
    assign entry_ptr = u_dut.head_r + ptr_t'(offset);
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !init_r && (ptr_t'(entry_ptr - u_dut.head_r) < dut_count)) begin
        if (u_dut.blocks_r[slot].pkt[TAG]) begin
          assert (picked_r && (entry_ptr == tracked_ptr_r));
          assert ((tracked_r && !started_r) ||
                  (ptr_t'(entry_ptr - u_dut.head_r) < ptr_t'(start_r - u_dut.head_r)));
        end
        if (tracked_r && (entry_ptr == tracked_ptr_r)) begin
          assert (u_dut.blocks_r[slot].pkt[TAG]);
        end
      end
    end
  end

endmodule
