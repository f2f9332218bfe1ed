// Park and wake of wait bundles in a loop buffer replay
// A replayed wait bundle parks the replay one cycle after the bundle before it is first
// presented, which is when a fetched one would be in X and park the FTG. From then on the wake
// and the FTG's latched wake are ours, and the successor follows three cycles after the release.
// We keep the releases of up to two parked wait bundles in order and report each park and release
// to the FTG's record of parks.
module gsi_loop_wake
  import gsi_pkg::*;
  import gsi_loop_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_exe_redirect,
    input  logic             i_cfg_drop,
    input  logic             i_deliver,
    input  logic             i_deliver_ok,
    input  logic             i_restart_loop,
    input  logic             i_cur_valid,
    input  logic             i_stop,
    input  logic             i_rep,
    input  logic             i_is_wait,
    input  logic             i_next_buf,
    input  logic             i_next_wait,
    input  logic             i_in_capture,
    input  lbuf_gate_e       i_gate,
    input  logic             i_gate_buf,
    input  logic             i_gate_wait,
    input  logic             i_parked,
    input  logic             i_wake,
    input  logic             i_wake_pending,
    output logic             o_gate_start,
    output logic             o_ftg_fell,
    output logic             o_wake_mine,
    output logic             o_rel_now,
    output logic             o_rel_first,
    output logic       [1:0] o_pre_rel,
    output logic             o_loop_park,
    output logic             o_loop_release,
    output logic             o_park_defer
);

  logic       parked_prev_r;
  logic       shown_before_r;
  logic       wait_window;
  logic [1:0] pre_rel_r;
  logic       gate_next_wait;
  logic       gate_ahead;
  logic       second_window;
  logic [1:0] next_rel_r;
  logic       rel_now;
  logic       wake_mine;
  logic       ftg_fell;
  logic       rel_first;
  logic       rel_second;
  logic       gate_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_prev_r <= 1'b0;
    end else begin
      parked_prev_r <= i_parked;
    end
  end

  assign ftg_fell = parked_prev_r && !i_parked;

  // A fetched wait bundle in D that still holds the FTG parked is older than the replayed one
  // after it, so the wake goes to the FTG first. Once the FTG has left that park, a park it takes
  // again is the deferred one of the fall-through, which is younger than the replayed one.
  logic ftg_first;
  logic ftg_freed_r;

  assign ftg_first = i_is_wait && !i_rep && i_parked && !ftg_freed_r;
  assign wait_window = (i_gate == GATE_NONE) && !i_stop &&
      ((i_rep && i_is_wait) || (shown_before_r && i_next_buf && i_next_wait && !ftg_first));

  // Two replayed wait bundles in a row can both be parked, because the second one's park begins
  // one cycle after the first is presented. Once the first is released, the next wake belongs to
  // the second, while the first still waits for decode or passes through the release gate.
  assign gate_next_wait = i_gate_buf && i_gate_wait &&
      ((i_gate == GATE_REL1) || (i_gate == GATE_REL2) || (i_gate == GATE_FTG));
  assign gate_ahead = gate_next_wait && !((i_gate == GATE_FTG) && i_parked);
  assign second_window = (i_gate == GATE_NONE) && !i_stop && i_rep && i_is_wait &&
      (pre_rel_r != 2'd0) && shown_before_r && i_next_buf && i_next_wait;

  // The same windows as above, with the loop-end match of the successor joined last, because the
  // wake goes on to the FTG's park and its offer of a block.
  logic gate_open;
  logic cur_open;
  logic next_open;

  assign gate_open = (i_gate == GATE_WAKE) || (gate_ahead && (pre_rel_r == 2'd0));
  assign cur_open = i_rep && i_is_wait && (pre_rel_r == 2'd0);
  assign next_open = shown_before_r &&
      ((pre_rel_r == 2'd0) ? !ftg_first : (i_rep && i_is_wait && (next_rel_r == 2'd0)));
  assign wake_mine = !i_cfg_drop && (gate_open ||
      ((i_gate == GATE_NONE) && !i_stop && (cur_open || (next_open && i_next_buf && i_next_wait))));
  assign rel_now = wake_mine && (i_wake || i_wake_pending);
  assign rel_second = rel_now && second_window;
  assign rel_first = rel_now && !second_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect || i_deliver) begin
      shown_before_r <= 1'b0;
    end else if (i_cur_valid) begin
      shown_before_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect || i_deliver) begin
      ftg_freed_r <= 1'b0;
    end else if (i_cur_valid && !i_rep && !i_parked) begin
      ftg_freed_r <= 1'b1;
    end
  end

  // The release of the second wait bundle moves to the first place when the first is delivered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect) begin
      pre_rel_r <= 2'd0;
    end else if (i_deliver && i_is_wait && i_rep) begin
      if (rel_second) begin
        pre_rel_r <= 2'd1;
      end else begin
        pre_rel_r <= (next_rel_r != 2'd0) ? 2'd2 : 2'd0;
      end
    end else if (!(i_rep || wait_window || gate_next_wait)) begin
      pre_rel_r <= 2'd0;
    end else if (rel_first) begin
      pre_rel_r <= 2'd1;
    end else if (pre_rel_r != 2'd0) begin
      pre_rel_r <= 2'd2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect || i_deliver || !second_window) begin
      next_rel_r <= 2'd0;
    end else if (rel_second) begin
      next_rel_r <= 2'd1;
    end else if (next_rel_r != 2'd0) begin
      next_rel_r <= 2'd2;
    end
  end

  // Every replayed wait bundle joins the FTG's record of parks, so that a redirect that drops it
  // after its release gives the wake back. A park released before its wait bundle is delivered
  // joins at the release, because a redirect can drop the bundle before it is delivered. In a
  // redirect cycle a wake is still ours, which is the wake taken first, and the FTG gives it back.
  logic early_rel;

  assign early_rel = rel_now && (i_gate != GATE_WAKE) &&
      !(i_deliver && i_is_wait && i_rep && !rel_second);
  assign o_loop_park = early_rel || (i_deliver_ok && i_rep && i_is_wait && (pre_rel_r == 2'd0));
  assign o_loop_release = rel_now;

  // A wait bundle that parks the FTG from X while a replay runs, or while the bundle in D will
  // start one, is the fall-through of that replay, and its park waits until it is presented.
  assign o_park_defer = i_rep || (i_cur_valid && !i_rep && i_in_capture) ||
      ((i_gate != GATE_NONE) && i_gate_buf);

  // A fetched wait bundle whose park was released a while ago needs no gate.
  assign gate_start = i_deliver_ok && !i_restart_loop && i_is_wait &&
      ((i_rep && (pre_rel_r != 2'd2)) || (!i_rep && i_next_buf && (i_parked || ftg_fell)));

  // outputs
  assign o_gate_start = gate_start;
  assign o_ftg_fell = ftg_fell;
  assign o_wake_mine = wake_mine;
  assign o_rel_now = rel_now;
  assign o_rel_first = rel_first;
  assign o_pre_rel = pre_rel_r;

  // assertions
`ifndef SYNTHESIS
  // verilog_format: off
  a_wake_gate_leaves : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_gate == GATE_WAKE) && (i_wake || i_wake_pending)) |-> ##[1:3] (i_gate == GATE_NONE));

  a_ftg_gate_leaves : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_gate == GATE_FTG) && ftg_fell) |-> ##[1:2] (i_gate == GATE_NONE));

  // two parks at once: the older one is released first, and no release is lost before delivery
  a_second_release_behind_first : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (next_rel_r != 2'd0) |-> (pre_rel_r != 2'd0));

  a_wake_gate_unreleased : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_gate == GATE_WAKE) |-> ((pre_rel_r == 2'd0) && (next_rel_r == 2'd0)));

  a_release_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((pre_rel_r != 2'd0) && !i_exe_redirect && !i_cfg_drop && !(i_deliver && i_is_wait && i_rep) &&
     !i_restart_loop && !i_stop) |=> (pre_rel_r != 2'd0));
  // verilog_format: on
`endif

endmodule
