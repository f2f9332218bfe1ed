// Loop buffer replay sequencer
// From a loop-back into a captured body we read the loop buffer one cycle ahead of delivery and
// hold the fetch side, the decompressor and the FTG until the replay ends. A wait bundle in the
// replay sends the sequencer through a release gate that waits for the wake, or for the FTG to
// leave its park, before the successor is read. The holds are released in the last replay cycle,
// so the fall-through reaches D in time to follow the replay.
module gsi_loop_replay
  import gsi_pkg::*;
  import gsi_loop_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_exe_redirect,
    input  logic             i_cfg_drop,
    input  logic             i_deliver_ok,
    input  logic             i_restart_loop,
    input  logic             i_gate_start,
    input  logic             i_next_buf,
    input  lbuf_idx_t        i_next_idx,
    input  logic             i_next_wait,
    input  pc_t              i_next_pc,
    input  logic             i_rel_now,
    input  logic             i_rel_first,
    input  logic       [1:0] i_pre_rel,
    input  logic             i_parked,
    input  logic             i_ftg_fell,
    input  logic             i_d_valid,
    input  logic             i_d_pred_taken,
    input  logic             i_d_load,
    input  logic             i_x_valid,
    input  logic             i_x_pred_taken,
    input  logic             i_x_corrected,
    output logic             o_rep,
    output lbuf_idx_t        o_rep_idx,
    output lbuf_gate_e       o_gate,
    output logic             o_gate_hold,
    output logic             o_gate_buf,
    output logic             o_gate_wait,
    output pc_t              o_gate_pc,
    output logic             o_rd_now,
    output lbuf_idx_t        o_rd_idx,
    output logic             o_cut_hold,
    output logic             o_decomp_hold
);

  // state
  logic       rep_r;
  lbuf_idx_t  rep_idx_r;
  lbuf_gate_e gate_r;
  logic       gate_hold_r;
  logic       gate_buf_r;
  lbuf_idx_t  gate_idx_r;
  logic       gate_wait_r;
  pc_t        gate_pc_r;
  logic       rd_now;
  lbuf_idx_t  rd_idx;
  logic       gate_read;

  assign gate_read = (gate_r == GATE_REL2) && gate_buf_r;

  // The fetch side and the FTG hold while the replay runs. The aligner and the X register are
  // released in the last replay cycle, so the fall-through can reach D and the bundle after it is
  // cut exactly one cycle before the fall-through is presented. When the replay starts, the bundle
  // after the fall-through is kept out of X, because a correction it raises in X must come after
  // the replay.
  logic rep_last;
  logic gate_last;
  logic release_cut;
  logic taken_next;
  logic corrected_next;
  logic d_corrected_r;
  logic late_hold_r;
  logic cut_hold;
  logic decomp_hold;

  assign rep_last = rep_r && i_deliver_ok && !i_next_buf && !i_gate_start && !i_restart_loop;
  assign gate_last = (gate_r == GATE_REL2) && !gate_buf_r;
  assign release_cut = rep_last || (gate_hold_r && gate_last);
  assign taken_next = i_d_valid ? i_d_pred_taken : (i_x_valid && i_x_pred_taken);
  assign decomp_hold = (rep_r && !rep_last) || (gate_hold_r && !gate_last);

  // A fall-through that raised its correction while the loop end waited in D already has its
  // successor fetched. We hold the cut for one more cycle, so the successor is still cut three
  // cycles after the fall-through's virtual cut, as after any correction. A fall-through still in
  // X here was cut when the replay started, and the replay holds its correction back anyway.
  assign corrected_next = i_d_valid && d_corrected_r;
  assign cut_hold = decomp_hold || (release_cut && (taken_next || corrected_next)) || late_hold_r ||
      (rd_now && !rep_r && i_x_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect) begin
      late_hold_r <= 1'b0;
    end else begin
      late_hold_r <= release_cut && corrected_next;
    end
  end

  // correction mark of the bundle in D
  always_ff @(posedge i_clk) begin
    if (i_d_load) d_corrected_r <= i_x_corrected;
  end

  // read one cycle ahead of delivery
  always_comb begin
    rd_now = 1'b0;
    rd_idx = i_next_idx;
    if (i_exe_redirect) begin
      rd_now = 1'b0;
    end else if (gate_read) begin
      rd_now = 1'b1;
      rd_idx = gate_idx_r;
    end else if (i_deliver_ok && i_next_buf && !i_gate_start && !i_restart_loop) begin
      rd_now = 1'b1;
    end
  end

  // replay and wake gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_r       <= 1'b0;
      rep_idx_r   <= '0;
      gate_r      <= GATE_NONE;
      gate_hold_r <= 1'b0;
      gate_buf_r  <= 1'b0;
      gate_idx_r  <= '0;
      gate_wait_r <= 1'b0;
      gate_pc_r   <= '0;
    end else if (i_exe_redirect || i_cfg_drop) begin
      rep_r       <= 1'b0;
      gate_r      <= GATE_NONE;
      gate_hold_r <= 1'b0;
      gate_buf_r  <= 1'b0;
    end else begin
      if (rd_now) rep_idx_r <= rd_idx;
      case (gate_r)
        GATE_NONE: begin
          if (i_deliver_ok && !i_restart_loop) begin
            if (i_gate_start) begin
              rep_r       <= 1'b0;
              gate_hold_r <= rep_r;
              gate_buf_r  <= i_next_buf;
              gate_idx_r  <= i_next_idx;
              gate_wait_r <= i_next_wait;
              gate_pc_r   <= i_next_pc;
              // The FTG parks on a fetched wait bundle and takes the wake itself.
              if (rep_r && i_rel_first) begin
                gate_r <= GATE_REL1;
              end else if (rep_r) begin
                gate_r <= (i_pre_rel == 2'd1) ? GATE_REL2 : GATE_WAKE;
              end else if (i_parked) begin
                gate_r <= GATE_FTG;
              end else begin
                gate_r <= GATE_REL2;
              end
            end else begin
              rep_r <= i_next_buf;
            end
          end else if (i_deliver_ok && i_restart_loop) begin
            rep_r <= 1'b0;
          end
        end
        GATE_WAKE: if (i_rel_now) gate_r <= GATE_REL1;
        GATE_FTG:  if (i_ftg_fell) gate_r <= GATE_REL2;
        GATE_REL1: gate_r <= GATE_REL2;
        GATE_REL2: begin
          gate_r      <= GATE_NONE;
          rep_r       <= gate_buf_r;
          gate_hold_r <= 1'b0;
        end
        default:   gate_r <= GATE_NONE;
      endcase
    end
  end

  // outputs
  assign o_rep         = rep_r;
  assign o_rep_idx     = rep_idx_r;
  assign o_gate        = gate_r;
  assign o_gate_hold   = gate_hold_r;
  assign o_gate_buf    = gate_buf_r;
  assign o_gate_wait   = gate_wait_r;
  assign o_gate_pc     = gate_pc_r;
  assign o_rd_now      = rd_now;
  assign o_rd_idx      = rd_idx;
  assign o_cut_hold    = cut_hold;
  assign o_decomp_hold = decomp_hold;

  // assertions
`ifndef SYNTHESIS
  // verilog_format: off
  a_replay_holds_decomp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decomp_hold |-> !i_d_load);
  // verilog_format: on
`endif

endmodule
