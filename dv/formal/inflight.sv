// In-flight queue: bundles resolve in delivery order, each exactly once, and a redirect drops all
module inflight_order
  import gsi_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_deliver,
    input bundle_t           i_deliver_bundle,
    input loop_stack_t       i_deliver_lstack,
    input logic              i_exe_valid,
    input logic              i_exe_redirect,
    input logic       [31:0] i_exe_target,
    input logic              i_exe_taken,
    input logic              i_exe_train,
    input logic              i_exe_again,
    input logic              i_pick
);

  typedef logic [INFLIGHT_IDX_W:0] count_t;

  logic        full;
  restart_t    restart;
  loop_stack_t restart_next_lstack;
  logic        restart_next_valid;
  logic [1:0]  restart_loop_pop;
  logic        restart_faulted;
  logic        train_valid;
  train_t      train;
  logic        wait_resolved;

  gsi_inflight u_dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_deliver            (i_deliver),
      .i_deliver_bundle     (i_deliver_bundle),
      .i_deliver_lstack     (i_deliver_lstack),
      .o_full               (full),
      .i_exe_valid          (i_exe_valid),
      .i_exe_redirect       (i_exe_redirect),
      .i_exe_target         (i_exe_target),
      .i_exe_taken          (i_exe_taken),
      .i_exe_train          (i_exe_train),
      .i_exe_again          (i_exe_again),
      .o_restart            (restart),
      .o_restart_next_lstack(restart_next_lstack),
      .o_restart_next_valid (restart_next_valid),
      .o_restart_loop_pop   (restart_loop_pop),
      .o_restart_faulted    (restart_faulted),
      .o_train_valid        (train_valid),
      .o_train              (train),
      .o_wait_resolved      (wait_resolved)
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // shadow occupancy
  count_t count_r;
  logic   pop;

  assign pop = i_exe_valid && !i_exe_redirect;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + count_t'(i_deliver) - count_t'(pop);
    end
  end

  // delivery and execute as the top drives them
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!(i_deliver && (count_r == count_t'(INFLIGHT_DEPTH))));
    assume (!(i_deliver && i_exe_redirect));
    assume (!(i_exe_valid && (count_r == '0)));
    assume (!(i_exe_valid && i_exe_again && !i_exe_redirect));
  end

  // One tracked bundle, picked freely at its delivery, has address bit 0 set and every other
  // bundle has it clear. The queue never looks at the address, so one bit is enough to see an
  // entry resolved out of order, twice, or after a redirect.
  logic   tracked_r;
  count_t ahead_r;
  logic   pick;

  assign pick = i_deliver && i_pick && !tracked_r;

  always_comb begin
    if (i_deliver) assume (i_deliver_bundle.pc[0] == pick);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect) begin
      tracked_r <= 1'b0;
    end else if (pick) begin
      tracked_r <= 1'b1;
      ahead_r   <= count_r - count_t'(pop);
    end else if (tracked_r && pop) begin
      if (ahead_r == '0) begin
        tracked_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // the tracked bundle resolves exactly when every older one has
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (full == (count_r == count_t'(INFLIGHT_DEPTH)));
      assert (restart_next_valid == (count_r > count_t'(1)));
      assert (restart.keep_live == (!i_exe_valid && (count_r == '0)));
      if (tracked_r) assert (ahead_r < count_r);
      if (i_exe_valid) assert (restart.pc[0] == (tracked_r && (ahead_r == '0)));
    end
  end

  // The queue's own state matches the shadow, which makes the checks above inductive.
  logic [INFLIGHT_IDX_W-1:0] tracked_slot;

  assign tracked_slot = u_dut.head_r + ahead_r[INFLIGHT_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (count_r <= count_t'(INFLIGHT_DEPTH));
      assert (u_dut.count_r == count_r);
      assert ((u_dut.tail_r - u_dut.head_r) == count_r[INFLIGHT_IDX_W-1:0]);
      if (count_r != '0) assert (u_dut.head_entry_r.pc[0] == u_dut.entry_r[u_dut.head_r].pc[0]);
    end
  end

  for (genvar slot = 0; slot < INFLIGHT_DEPTH; slot++) begin : g_slot
    logic [INFLIGHT_IDX_W-1:0] position;
    assign position = INFLIGHT_IDX_W'(slot) - u_dut.head_r;
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !init_r && (count_t'(position) < count_r)) begin
        assert (u_dut.entry_r[slot].pc[0] == (tracked_r && (INFLIGHT_IDX_W'(slot) == tracked_slot)));
      end
    end
  end

endmodule
