// Loop control: the wake gate of a parked replay is left within three cycles of its wake, and
// the releases of two wait bundles parked at once are kept in order
module loop_wake
  import gsi_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_lbuf_en,
    input logic              i_cfg_write,
    input logic              i_d_valid,
    input bundle_t           i_d_bundle,
    input logic              i_d_load,
    input bundle_t           i_d_load_bundle,
    input logic              i_x_valid,
    input logic              i_x_pred_taken,
    input logic              i_deliver,
    input logic              i_exe_redirect,
    input logic              i_exe_valid,
    input logic              i_exe_taken,
    input logic              i_exe_again,
    input logic              i_exe_loop_save,
    input logic              i_exe_loop_restore,
    input loop_stack_t       i_exe_loop_stack,
    input restart_t          i_exe_restart,
    input loop_stack_t       i_exe_next_lstack,
    input logic              i_exe_next_valid,
    input logic        [1:0] i_exe_loop_pop,
    input logic              i_exe_faulted,
    input logic              i_parked,
    input logic              i_wake,
    input logic              i_wake_pending
);

  logic        d_ready;
  logic        hold;
  logic        cut_hold;
  logic        decomp_hold;
  logic        valid;
  bundle_t     bundle;
  loop_stack_t lstack;
  loop_stack_t loop_stack;
  logic        restart_valid;
  restart_t    restart;
  logic        loop_restart_valid;
  logic        wake_taken;
  logic        wake_clear;
  logic        loop_park;
  logic        loop_release;
  logic        replay_parked;

  gsi_loop u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_lbuf_en           (i_lbuf_en),
      .i_cfg_write         (i_cfg_write),
      .i_d_valid           (i_d_valid),
      .i_d_bundle          (i_d_bundle),
      .i_d_load            (i_d_load),
      .i_d_load_bundle     (i_d_load_bundle),
      .i_x_valid           (i_x_valid),
      .i_x_pred_taken      (i_x_pred_taken),
      .o_d_ready           (d_ready),
      .o_hold              (hold),
      .o_cut_hold          (cut_hold),
      .o_decomp_hold       (decomp_hold),
      .o_valid             (valid),
      .o_bundle            (bundle),
      .i_deliver           (i_deliver),
      .o_lstack            (lstack),
      .i_exe_redirect      (i_exe_redirect),
      .i_exe_valid         (i_exe_valid),
      .i_exe_taken         (i_exe_taken),
      .i_exe_again         (i_exe_again),
      .i_exe_loop_save     (i_exe_loop_save),
      .i_exe_loop_restore  (i_exe_loop_restore),
      .i_exe_loop_stack    (i_exe_loop_stack),
      .i_exe_restart       (i_exe_restart),
      .i_exe_next_lstack   (i_exe_next_lstack),
      .i_exe_next_valid    (i_exe_next_valid),
      .i_exe_loop_pop      (i_exe_loop_pop),
      .i_exe_faulted       (i_exe_faulted),
      .o_loop_stack        (loop_stack),
      .o_restart_valid     (restart_valid),
      .o_restart           (restart),
      .o_loop_restart_valid(loop_restart_valid),
      .i_parked            (i_parked),
      .i_wake              (i_wake),
      .i_wake_pending      (i_wake_pending),
      .o_wake_taken        (wake_taken),
      .o_wake_clear        (wake_clear),
      .o_loop_park         (loop_park),
      .o_loop_release      (loop_release),
      .o_replay_parked     (replay_parked)
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Cycles since the gate was released: a wake of a parked replay, or the FTG leaving its park
  // while the gate follows it. Cleared once the gate is open again.
  localparam logic [2:0] GATE_NONE = 3'd0;
  localparam logic [2:0] GATE_WAKE = 3'd1;
  localparam logic [2:0] GATE_FTG = 3'd2;

  logic [2:0] gate;
  logic       parked_r;
  logic       released_r;
  logic [2:0] age_r;
  logic [2:0] limit_r;
  logic       wake_release;
  logic       ftg_release;

  assign gate         = 3'(u_dut.u_replay.gate_r);
  assign wake_release = (gate == GATE_WAKE) && (i_wake || i_wake_pending);
  assign ftg_release  = (gate == GATE_FTG) && parked_r && !i_parked;

  always_ff @(posedge i_clk) begin
    parked_r <= i_rst_n && i_parked;
    if (!i_rst_n || (gate == GATE_NONE)) begin
      released_r <= 1'b0;
      age_r      <= '0;
    end else if (!released_r && (wake_release || ftg_release)) begin
      released_r <= 1'b1;
      age_r      <= 3'd1;
      limit_r    <= wake_release ? 3'd3 : 3'd2;
    end else if (released_r) begin
      age_r <= age_r + 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (replay_parked == (gate == GATE_WAKE));
      if (released_r && (age_r >= limit_r)) begin
        assert (gate == GATE_NONE);
      end

      // Of two replayed wait bundles parked at once, the second is released only behind the
      // first, and a replay waits in its wake gate only while it holds no release for later.
      if (u_dut.u_wake.next_rel_r != 2'd0) assert (u_dut.u_wake.pre_rel_r != 2'd0);
      if (gate == GATE_WAKE) begin
        assert ((u_dut.u_wake.pre_rel_r == 2'd0) && (u_dut.u_wake.next_rel_r == 2'd0));
      end
    end
  end

endmodule
