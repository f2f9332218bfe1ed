// Loop buffer capture writer
// A buffered loop setup starts a capture, and every bundle of the first iteration is written into
// the loop buffer as it enters D, until the root level loops back or exits. A transfer, an
// unbuffered setup, an overflow or a configuration write drops the capture. Reads of the replay
// take the buffer port first, and a write that meets one waits as the pending write.
module gsi_loop_capture
  import gsi_pkg::*;
  import gsi_loop_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_cfg_write,
    input  logic                         i_d_load,
    input  bundle_t                      i_d_load_bundle,
    input  bundle_t                      i_d_bundle,
    input  pc_t                          i_d_seq_next,
    input  logic                         i_deliver,
    input  logic                         i_deliver_ok,
    input  logic                         i_exe_redirect,
    input  logic                         i_cfg_drop,
    input  logic                         i_restart_loop,
    input  logic                         i_arm_capture,
    input  logic                         i_new_capture,
    input  logic                         i_drop_capture,
    input  logic                         i_root_pops,
    input  logic                         i_is_xfer,
    input  logic       [            1:0] i_depth,
    input  logic       [LOOP_LEVELS-1:0] i_pops,
    input  logic                         i_back_any,
    input  logic       [            1:0] i_back_level,
    input  logic                         i_rep,
    input  lbuf_idx_t                    i_rep_idx,
    input  lbuf_gate_e                   i_gate,
    input  logic                         i_rd_now,
    input  lbuf_idx_t                    i_rd_idx,
    output logic                         o_cap_valid,
    output logic                         o_capturing,
    output logic       [            1:0] o_cap_root,
    output logic       [LOOP_LEVELS-1:0] o_root_mask,
    output logic       [LOOP_LEVELS-1:0] o_capture_mask,
    output lbuf_cnt_t                    o_del_idx,
    output ghr_t                         o_cap_ghr,
    output ras_ptr_t                     o_cap_ras_ptr,
    output pc_t                          o_cap_ras_top,
    output logic                         o_wr_now,
    output logic                         o_ram_en,
    output logic                         o_ram_we,
    output lbuf_idx_t                    o_ram_addr,
    output lbuf_word_t                   o_ram_wdata
);

  typedef logic [1:0] level_t;

  // state
  logic                        cap_valid_r;
  logic                        capturing_r;
  level_t                      cap_root_r;
  lbuf_cnt_t                   wr_idx_r;
  lbuf_cnt_t                   del_idx_r;
  logic                        pend_r;
  lbuf_idx_t                   pend_idx_r;
  ghr_t                        cap_ghr_r;
  ras_ptr_t                    cap_ras_ptr_r;
  pc_t                         cap_ras_top_r;

  // levels of the capture
  logic      [LOOP_LEVELS-1:0] root_mask;
  logic      [LOOP_LEVELS-1:0] capture_mask;

  always_comb begin
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      root_mask[level]    = (cap_root_r == level_t'(level));
      capture_mask[level] = (level_t'(level) >= cap_root_r);
    end
  end

  // capture writes
  logic       ram_en;
  logic       ram_we;
  lbuf_idx_t  ram_addr;
  lbuf_word_t ram_wdata;
  logic       wr_now;
  logic       hold_read;
  lbuf_word_t load_word;
  lbuf_word_t pend_word;
  logic       load_write;
  logic       capturing_now;
  logic       root_done;
  lbuf_cnt_t  wr_base;

  // A bundle is written as it enters D. The bundle entering D in the cycle that starts a replay is
  // written later from D, in the first cycle the buffer is not read.
  assign root_done     = i_deliver_ok && capturing_r && (((i_pops & root_mask) != '0) ||
      (i_back_any && (i_back_level == cap_root_r)));
  assign capturing_now = (capturing_r && !root_done && !i_drop_capture) || i_new_capture;
  assign wr_base = i_new_capture ? '0 : wr_idx_r;
  assign load_write    = i_d_load && capturing_now && !i_exe_redirect && !i_restart_loop &&
      (wr_base < lbuf_cnt_t'(LOOP_BUF_BUNDLES));

  always_comb begin
    load_word                  = '0;
    load_word.entry.pc         = i_d_load_bundle.pc;
    load_word.entry.len        = i_d_load_bundle.len;
    load_word.entry.header     = i_d_load_bundle.header;
    load_word.entry.slot       = i_d_load_bundle.slot;
    load_word.entry.slot_valid = i_d_load_bundle.slot_valid;
    load_word.seq_next         = i_d_load_bundle.pc + PC_W'(i_d_load_bundle.len);
    load_word.static_mode      = i_d_load_bundle.static_mode;
    pend_word                  = '0;
    pend_word.entry.pc         = i_d_bundle.pc;
    pend_word.entry.len        = i_d_bundle.len;
    pend_word.entry.header     = i_d_bundle.header;
    pend_word.entry.slot       = i_d_bundle.slot;
    pend_word.entry.slot_valid = i_d_bundle.slot_valid;
    pend_word.seq_next         = i_d_seq_next;
    pend_word.static_mode      = i_d_bundle.static_mode;
  end

  // A macro may drive its output on a write as well, so the deferred write waits until the
  // replayed bundle on the output has been taken.
  assign wr_now = !i_rd_now && (load_write || (pend_r && cap_valid_r && (!i_rep || i_deliver)));

  // The macro's read data is not kept over a cycle without a read, so a replayed bundle that decode
  // has not taken yet is read again from its own row.
  assign hold_read = i_rep && !i_deliver;

  always_comb begin
    ram_en    = i_rd_now || wr_now || hold_read;
    ram_we    = !i_rd_now && wr_now;
    ram_addr  = i_rd_idx;
    ram_wdata = load_word;
    if (!i_rd_now) begin
      if (load_write) begin
        ram_addr  = lbuf_idx_t'(wr_base);
        ram_wdata = load_word;
      end else if (hold_read) begin
        ram_addr = i_rep_idx;
      end else begin
        ram_addr  = pend_idx_r;
        ram_wdata = pend_word;
      end
    end
  end

  // capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
      capturing_r <= 1'b0;
      cap_root_r  <= '0;
      wr_idx_r    <= '0;
      del_idx_r   <= '0;
      pend_r      <= 1'b0;
      pend_idx_r  <= '0;
    end else if (i_exe_redirect || i_cfg_drop) begin
      cap_valid_r <= 1'b0;
      capturing_r <= 1'b0;
      pend_r      <= 1'b0;
    end else begin
      if (load_write) wr_idx_r <= wr_base + 1'b1;
      if (wr_now && !load_write) pend_r <= 1'b0;
      if (load_write && i_rd_now) begin
        pend_r     <= 1'b1;
        pend_idx_r <= lbuf_idx_t'(wr_base);
      end
      if (i_deliver_ok && capturing_r && !i_rep) del_idx_r <= del_idx_r + 1'b1;

      if (i_restart_loop && !i_cfg_drop) begin
        cap_valid_r <= i_arm_capture;
        capturing_r <= i_arm_capture;
        cap_root_r  <= i_back_level;
        wr_idx_r    <= '0;
        del_idx_r   <= '0;
        pend_r      <= 1'b0;
      end else if (i_new_capture) begin
        cap_valid_r <= 1'b1;
        capturing_r <= 1'b1;
        cap_root_r  <= i_depth;
        wr_idx_r    <= lbuf_cnt_t'(load_write);
        del_idx_r   <= '0;
        pend_r      <= 1'b0;
      end else if (i_drop_capture || (i_deliver_ok && i_root_pops) ||
                   (i_cfg_write && !i_rep && (i_gate == GATE_NONE))) begin
        cap_valid_r <= 1'b0;
        capturing_r <= 1'b0;
        pend_r      <= 1'b0;
      end else if (root_done) begin
        capturing_r <= 1'b0;
      end else if (i_deliver_ok && i_is_xfer && cap_valid_r) begin
        cap_valid_r <= 1'b0;
        capturing_r <= 1'b0;
        pend_r      <= 1'b0;
      end
    end
  end

  // ghr and return stack of the captured body, which holds no transfer
  always_ff @(posedge i_clk) begin
    if (load_write && (wr_idx_r == '0)) begin
      cap_ghr_r     <= i_d_load_bundle.ckpt.ghr;
      cap_ras_ptr_r <= i_d_load_bundle.ckpt.ras_ptr;
      cap_ras_top_r <= i_d_load_bundle.ckpt.ras_top;
    end
  end

  // outputs
  assign o_cap_valid    = cap_valid_r;
  assign o_capturing    = capturing_r;
  assign o_cap_root     = cap_root_r;
  assign o_root_mask    = root_mask;
  assign o_capture_mask = capture_mask;
  assign o_del_idx      = del_idx_r;
  assign o_cap_ghr      = cap_ghr_r;
  assign o_cap_ras_ptr  = cap_ras_ptr_r;
  assign o_cap_ras_top  = cap_ras_top_r;
  assign o_wr_now       = wr_now;
  assign o_ram_en       = ram_en;
  assign o_ram_we       = ram_we;
  assign o_ram_addr     = ram_addr;
  assign o_ram_wdata    = ram_wdata;

  logic unused_fields;
  assign unused_fields = ^{i_d_load_bundle.fault, i_d_load_bundle.pred_next,
                           i_d_load_bundle.pred_taken, i_d_load_bundle.btb_hit,
                           i_d_load_bundle.btb_way, i_d_load_bundle.ckpt.lpred,
                           i_d_load_bundle.lbuf_en,
                           i_d_bundle.fault, i_d_bundle.pred_next, i_d_bundle.pred_taken,
                           i_d_bundle.btb_hit, i_d_bundle.btb_way, i_d_bundle.ckpt,
                           i_d_bundle.lbuf_en};

  // assertions
`ifndef SYNTHESIS
  // verilog_format: off
  a_no_read_and_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_rd_now && wr_now));

  a_hold_read_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_read |-> !(i_rd_now || wr_now));

  a_one_pending_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pend_r && load_write));

  a_capture_in_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capturing_r |-> (del_idx_r <= lbuf_cnt_t'(LOOP_BUF_BUNDLES)));
  // verilog_format: on
`endif

endmodule
