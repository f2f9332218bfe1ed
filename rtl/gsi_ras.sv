// Return stack of the FTG
// The speculative stack is pushed by predicted calls, and a restart puts back the top entry kept in
// its checkpoint. A second copy changes only with resolved calls and returns, and an execute
// redirect copies it back whole, because a pop, pop, push while the FTG runs ahead reuses an entry
// below the checkpointed top.
module gsi_ras
  import gsi_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  ras_ptr_t i_look_ptr,
    output pc_t      o_look_below,
    input  ras_ptr_t i_restart_ptr,
    output pc_t      o_restart_below,
    input  logic     i_restore,
    input  ras_ptr_t i_restore_ptr,
    input  pc_t      i_restore_top,
    input  logic     i_push,
    input  ras_ptr_t i_push_ptr,
    input  pc_t      i_push_data,
    input  logic     i_resolve_valid,
    input  restart_t i_resolve,
    input  logic     i_copy_back,
    output ras_ptr_t o_resolved_ptr,
    output pc_t      o_resolved_top
);

  pc_t      ras_r            [RAS_DEPTH];
  pc_t      resolved_r       [RAS_DEPTH];
  ras_ptr_t resolved_ptr_r;
  pc_t      resolved_nxt     [RAS_DEPTH];
  ras_ptr_t resolved_ptr_nxt;
  logic     resolve_step;

  // entries below the top
  assign o_look_below    = ras_r[i_look_ptr-1'b1];
  assign o_restart_below = ras_r[i_restart_ptr-1'b1];

  // stack as resolved, with this cycle's resolve applied
  assign resolve_step    = i_resolve_valid && i_resolve.apply;

  always_comb begin
    resolved_nxt     = resolved_r;
    resolved_ptr_nxt = resolved_ptr_r;
    if (resolve_step && (i_resolve.kind == CTRL_CALL)) begin
      resolved_ptr_nxt               = resolved_ptr_r + 1'b1;
      resolved_nxt[resolved_ptr_nxt] = i_resolve.seq_next;
    end else if (resolve_step && (i_resolve.kind == CTRL_RETURN)) begin
      resolved_ptr_nxt = resolved_ptr_r - 1'b1;
    end
  end

  assign o_resolved_ptr = resolved_ptr_nxt;
  assign o_resolved_top = resolved_nxt[resolved_ptr_nxt];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < RAS_DEPTH; i++) resolved_r[i] <= '0;
      resolved_ptr_r <= '0;
    end else begin
      resolved_r     <= resolved_nxt;
      resolved_ptr_r <= resolved_ptr_nxt;
    end
  end

  // speculative stack
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < RAS_DEPTH; i++) ras_r[i] <= '0;
    end else if (i_copy_back) begin
      ras_r <= resolved_nxt;
    end else begin
      if (i_restore) ras_r[i_restore_ptr] <= i_restore_top;
      if (i_push) ras_r[i_push_ptr] <= i_push_data;
    end
  end

  logic unused_resolve;
  assign unused_resolve = ^{
      i_resolve.target,
      i_resolve.target_second,
      i_resolve.target_third,
      i_resolve.park,
      i_resolve.keep_live,
      i_resolve.ckpt,
      i_resolve.taken,
      i_resolve.pc,
      i_resolve.exit_pc,
      i_resolve.lstack
  };

`ifndef SYNTHESIS
  a_no_write_with_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_back |-> !i_push);
`endif

endmodule
