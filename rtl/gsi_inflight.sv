// In-flight queue of delivered, unresolved bundles
// Each delivered bundle gets one entry with the predictor state before it and what training needs.
// Execute resolves the oldest entry, and a redirect turns that entry (or the oldest unresolved one)
// into an FTG restart in the same cycle and drops every entry. Training goes out one cycle after
// the resolve.
module gsi_inflight
  import gsi_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_deliver,
    input  bundle_t            i_deliver_bundle,
    input  loop_stack_t        i_deliver_lstack,
    output logic               o_full,
    input  logic               i_exe_valid,
    input  logic               i_exe_redirect,
    input  logic        [31:0] i_exe_target,
    input  logic               i_exe_taken,
    input  logic               i_exe_train,
    input  logic               i_exe_again,
    output restart_t           o_restart,
    output loop_stack_t        o_restart_next_lstack,
    output logic               o_restart_next_valid,
    output logic        [ 1:0] o_restart_loop_pop,
    output logic               o_restart_faulted,
    output logic               o_train_valid,
    output train_t             o_train,
    output logic               o_wait_resolved
);

  typedef logic [INFLIGHT_IDX_W:0] count_t;

  typedef struct packed {
    pc_t         pc;
    bundle_len_t len;
    ctrl_kind_e  kind;
    logic        faulted;
    logic        waits;
    logic        static_mode;
    logic        btb_hit;
    logic        btb_way;
    pred_ckpt_t  ckpt;
    logic [1:0]  loop_pop;
    loop_stack_t lstack;
  } entry_t;

  entry_t                       entry_r        [INFLIGHT_DEPTH];
  entry_t                       deliver_entry;
  logic    [INFLIGHT_IDX_W-1:0] head_r;
  logic    [INFLIGHT_IDX_W-1:0] tail_r;
  count_t                       count_r;

  // The oldest entry and the loop levels of the one after it are kept in registers of their own,
  // so a resolve reads them without a mux from the head pointer.
  entry_t                       head_entry_r;
  loop_stack_t                  next_lstack_r;
  entry_t                       head;
  header_t                      deliver_header;
  pc_t                          head_seq_next;
  pc_t                          head_exit_pc;
  logic                         empty;
  logic                         resolve;
  logic                         pop;

  assign head            = head_entry_r;
  assign head_seq_next   = head.pc + PC_W'(head.len);
  assign head_exit_pc    = head_seq_next - 1'b1;
  assign empty           = (count_r == '0);
  assign o_full          = (count_r == count_t'(INFLIGHT_DEPTH));
  assign resolve         = i_exe_valid && !empty;

  // a parked wait bundle completes, replayed ones included
  assign o_wait_resolved = resolve && !(i_exe_redirect && i_exe_again) && head.waits &&
      !head.faulted;
  assign pop             = resolve && !i_exe_redirect;
  assign deliver_header  = i_deliver_bundle.header;

  // restart
  // Faulted and static-mode bundles leave the predictor state alone, so their completion applies
  // nothing.
  always_comb begin
    o_restart           = '0;
    o_restart.target    = i_exe_target[XLEN-1:1];
    o_restart.target_second = i_exe_target[XLEN-1:4] + 1'b1;
    o_restart.target_third  = i_exe_target[XLEN-1:4] + PKT_W'(2);
    o_restart.park      = 1'b0;
    o_restart.keep_live = !i_exe_valid && empty;
    o_restart.ckpt      = head.ckpt;
    o_restart.apply     = i_exe_valid && !i_exe_again && !head.faulted && !head.static_mode;
    o_restart.kind      = head.kind;
    o_restart.taken     = i_exe_taken;
    o_restart.pc        = head.pc;
    o_restart.seq_next  = head_seq_next;
    o_restart.exit_pc   = head_exit_pc;
    o_restart.lstack    = head.lstack;
  end

  // loop state after the oldest entry, for a redirect tied to it
  assign o_restart_next_lstack = next_lstack_r;
  assign o_restart_next_valid  = (count_r > count_t'(1));
  assign o_restart_loop_pop    = head.loop_pop;
  assign o_restart_faulted     = head.faulted;

  // queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else if (i_exe_redirect) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_deliver) tail_r <= tail_r + 1'b1;
      if (pop) head_r <= head_r + 1'b1;
      count_r <= count_r + count_t'(i_deliver) - count_t'(pop);
    end
  end

  always_comb begin
    deliver_entry.pc          = i_deliver_bundle.pc;
    deliver_entry.len         = i_deliver_bundle.len;
    deliver_entry.kind        = deliver_header.ctrl;
    deliver_entry.faulted     = (i_deliver_bundle.fault != FAULT_NONE);
    deliver_entry.waits       = (deliver_header.wait_kind != WAIT_NONE);
    deliver_entry.static_mode = i_deliver_bundle.static_mode;
    deliver_entry.btb_hit     = i_deliver_bundle.btb_hit;
    deliver_entry.btb_way     = i_deliver_bundle.btb_way;
    deliver_entry.ckpt        = i_deliver_bundle.ckpt;
    deliver_entry.loop_pop    = deliver_header.loop_pop;
    deliver_entry.lstack      = i_deliver_lstack;
  end

  always_ff @(posedge i_clk) begin
    if (i_deliver) begin
      entry_r[tail_r] <= deliver_entry;
    end
  end

  // head copies
  // A pop takes the entry after the head, or the delivered one when that is the only entry left.
  // The copies are loaded regardless of whether the entry they name exists, because nothing reads
  // them before it does.
  logic [INFLIGHT_IDX_W-1:0] next_idx;
  logic [INFLIGHT_IDX_W-1:0] after_next_idx;

  assign next_idx       = head_r + 1'b1;
  assign after_next_idx = head_r + INFLIGHT_IDX_W'(2);

  always_ff @(posedge i_clk) begin
    if (pop) begin
      head_entry_r  <= (count_r == count_t'(1)) ? deliver_entry : entry_r[next_idx];
      next_lstack_r <= (count_r == count_t'(2)) ? i_deliver_lstack : entry_r[after_next_idx].lstack;
    end else begin
      if (empty) head_entry_r <= deliver_entry;
      if (count_r == count_t'(1)) next_lstack_r <= i_deliver_lstack;
    end
  end

  // training, one cycle after the resolve
  // Static-mode and faulted bundles do not train, to keep the tables free of code that never
  // looks them up.
  logic   train_nxt;
  train_t train_r;
  logic   train_valid_r;

  assign train_nxt = resolve && i_exe_train && !head.faulted && !head.static_mode && (is_transfer(
      head.kind
  ) || head.btb_hit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_valid_r <= 1'b0;
      train_r       <= '0;
    end else begin
      train_valid_r <= train_nxt;
      if (train_nxt) begin
        train_r.kind    <= head.kind;
        train_r.taken   <= i_exe_taken;
        train_r.exit_pc <= head_exit_pc;
        train_r.target  <= i_exe_target[XLEN-1:1];
        train_r.ghr     <= head.ckpt.ghr;
        train_r.btb_hit <= head.btb_hit;
        train_r.btb_way <= head.btb_way;
        // Offset plus length past eight parcels means the bundle ends in the next packet.
        train_r.two_packets <= (5'(head.pc[2:0]) + 5'(head.len)) > 5'd8;
      end
    end
  end

  assign o_train_valid = train_valid_r;
  assign o_train       = train_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_exe_target[0], i_deliver_bundle.slot, i_deliver_bundle.slot_valid,
                           i_deliver_bundle.pred_next, i_deliver_bundle.pred_taken,
                           i_deliver_bundle.lbuf_en, deliver_header.decode,
                           deliver_header.hint, deliver_header.cmask,
                           deliver_header.slots_m1};

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(INFLIGHT_DEPTH));
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tail_r - head_r) == count_r[INFLIGHT_IDX_W-1:0]);
  a_no_deliver_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> !i_deliver);
  a_no_resolve_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty |-> !i_exe_valid);
  a_no_deliver_on_redirect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_exe_redirect |-> !i_deliver);
  a_again_needs_redirect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_exe_valid && i_exe_again) |-> i_exe_redirect);
  a_head_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !empty |-> (head_entry_r == entry_r[head_r]));
  a_next_lstack_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_restart_next_valid |-> (next_lstack_r == entry_r[head_r+1'b1].lstack));
  a_restart_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_exe_redirect && !empty) |-> !$isunknown(
      o_restart.ckpt
  ));

  // resolve order
  // Each entry keeps its delivery number since the last redirect, and the head must always hold
  // the number of bundles resolved since then. The proof is dv/formal/inflight.sby.
  logic [7:0] deliver_seq_r;
  logic [7:0] resolve_seq_r;
  logic [7:0] entry_seq_r   [INFLIGHT_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_exe_redirect) begin
      deliver_seq_r <= '0;
      resolve_seq_r <= '0;
    end else begin
      if (i_deliver) deliver_seq_r <= deliver_seq_r + 1'b1;
      if (pop) resolve_seq_r <= resolve_seq_r + 1'b1;
    end
    if (i_deliver) entry_seq_r[tail_r] <= deliver_seq_r;
  end

  a_resolve_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resolve |-> (entry_seq_r[head_r] == resolve_seq_r));
  a_unresolved_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deliver_seq_r - resolve_seq_r) == 8'(count_r));
  a_redirect_drops_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_exe_redirect |=> empty);
`endif

endmodule
