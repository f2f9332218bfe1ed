// Unit testbench of the fetch target generator

module tb_ftg;
  import gsi_pkg::*;

  // TCM_BASE is moved off zero so the window below crosses the TCM start and a page boundary.
  parameter int unsigned TCM_BANK_BYTES = 65536;
  parameter logic [31:0] TCM_BASE = 32'h0002_0000;
  parameter int RANDOM_CYCLES = 40000;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int TCM_LSB = $clog2(2 * TCM_BANK_BYTES);

  // code window of 64 packets around the TCM start
  localparam pkt_addr_t WINDOW_PKT = pkt_addr_t'((TCM_BASE >> 4) - 32'd32);
  localparam int WINDOW_PKTS = 64;

  // clock, reset and watchdog
  logic clk;
  logic  rst_n;
  int    cycle;
  int    errors;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // DUT ports
  region_cfg_t [REGIONS-1:0] region_cfg;
  logic                      static_all;
  logic                      exe_valid;
  restart_t                  exe;
  restart_t                  exe_in;
  logic                      exe_redirect;
  logic                      resolve_valid;
  restart_t                  resolve;
  logic                      fix_valid;
  restart_t                  fix;
  logic                      train_valid;
  train_t                    train;
  logic                      inval_valid;
  pkt_addr_t                 inval_pkt;
  logic                      inval_way;
  logic                      wake;
  logic                      wake_clear;
  logic                      wake_pending;
  logic                      oldest_valid;
  pred_ckpt_t                oldest_ckpt;
  logic                      hold;
  logic                      limit_hold;
  logic                      lbuf_en;
  logic                      park_defer;
  logic                      park_deferred;
  logic                      x_move;
  raw_bundle_t               x_bundle;
  loop_stack_t               x_lpred;
  logic                      held;
  logic                      parked;
  logic                      t_loaded;
  logic                      t_valid;
  block_t                    t_block;
  logic                      t_kill;
  logic                      t_ready;
  logic                      pred_valid;
  block_pred_t               pred;

  // The in-flight queue and the loop unit sum the packets after a restart's target.
  always_comb begin
    exe_in               = exe;
    exe_in.target_second = exe.target[PC_W-1:3] + 1'b1;
    exe_in.target_third  = exe.target[PC_W-1:3] + PKT_W'(2);
  end
  gsi_ftg #(
      .XIP_EN        (1'b1),
      .TCM_BANK_BYTES(TCM_BANK_BYTES),
      .TCM_BASE      (TCM_BASE)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_region_cfg       (region_cfg),
      .i_static_all       (static_all),
      .i_exe_restart_valid(exe_valid),
      .i_exe_restart      (exe_in),
      .i_exe_redirect     (exe_redirect),
      .i_resolve_valid    (resolve_valid),
      .i_resolve          (resolve),
      .i_fix_restart_valid(fix_valid),
      .i_fix_restart      (fix),
      .i_train_valid      (train_valid),
      .i_train            (train),
      .i_btb_inval_valid  (inval_valid),
      .i_btb_inval_pkt    (inval_pkt),
      .i_btb_inval_way    (inval_way),
      .i_oldest_valid     (oldest_valid),
      .i_oldest_ckpt      (oldest_ckpt),
      .i_hold             (hold),
      .i_x_move           (x_move),
      .i_x_bundle         (x_bundle),
      .i_x_seq_next       (x_bundle.pc + pc_t'(x_bundle.len)),
      .o_x_lpred          (x_lpred),
      .i_wake             (wake),
      .i_wake_clear       (wake_clear),
      .o_wake_pending     (wake_pending),
      .i_wait_resolved    (wait_resolved),
      .i_wait_dropped     (wait_dropped),
      .i_loop_park        (loop_park),
      .i_loop_release   (loop_release),
      .i_park_defer       (park_defer),
      .i_limit_hold       (limit_hold),
      .o_held             (held),
      .o_parked           (parked),
      .o_park_deferred    (park_deferred),
      .o_t_valid          (t_valid),
      .o_t_loaded         (t_loaded),
      .o_t_block          (t_block),
      .o_t_kill           (t_kill),
      .i_t_ready          (t_ready),
      .o_pred_valid       (pred_valid),
      .o_pred             (pred)
  );

  // Reference model. We scan a block parcel by parcel from its entry, and the first parcel that
  // ends a predicted-taken BTB entry ends the block.

  typedef struct {
    bit         valid;
    bit [11:0]  tag;
    bit [2:0]   exit_parcel;
    ctrl_kind_e kind;
    pc_t        target;
    bit         two_packets;
  } model_entry_t;

  model_entry_t m_btb[2][64][2];
  bit m_next[2][64];
  bit [1:0] m_ctr[1024];
  pc_t m_ras[8];
  pc_t m_commit[8];  // return stack as resolved
  bit [2:0] m_commit_ptr;

  bit m_started;
  bit m_parked;
  bit m_pending;
  bit m_defer;  // a park that begins only after the replay hold that follows it
  bit m_defer_seen;
  bit m_wait_used[$];  // parked wait bundles not completed, oldest first, and their releases
  int m_wait_id[$];
  int m_park_id;  // record of the FTG's park, -1 for none
  int m_loop_id;  // record of the last replayed park
  int m_next_id;
  logic wait_resolved;
  logic wait_dropped;
  logic loop_park;
  logic loop_release;
  bit m_t_valid;
  pkt_addr_t m_t_pkt;
  parcel_idx_t m_t_entry;
  pred_ckpt_t m_t_ckpt;
  pkt_attr_t m_t_attr[2];  // attributes of the block in T, from the configuration now
  bit m_pred_valid;
  block_pred_t m_pred;
  pred_ckpt_t m_pred_state;
  loop_stack_t m_seq_lpred;  // loop levels after the T block when nothing ends it
  loop_stack_t m_x_lpred;

  // coverage counters
  int n_accept, n_kill, n_kill_second, n_return, n_call, n_branch_taken, n_static_skip;
  int n_given_back;
  int n_release_now, n_release_pending, n_keep_live, n_apply, n_exe, n_fix, n_park, n_resets;
  int n_inval, n_train, n_attr_hit, n_attr_tcm, n_entry_skip;
  int n_loop_back, n_loop_pops, n_loop_shared, n_loop_after_btb, n_hold, n_oldest;
  int n_x_setup, n_x_pop, n_x_back, n_x_end_pop, n_wait_dropped, n_loop_park;
  int n_defer_begin, n_defer_latched, n_loop_release, n_restart_park, n_restart_taken;

  function automatic pkt_attr_t model_attr(pkt_addr_t pkt);
    pkt_attr_t a;
    bit [31:0] byte_addr;
    byte_addr = {pkt, 4'h0};
    a = '0;
    a.in_tcm = (byte_addr >= TCM_BASE) && (byte_addr - TCM_BASE < 2 * TCM_BANK_BYTES);
    for (int r = 0; r < REGIONS; r++) begin
      if (region_cfg[r].enable && byte_addr[31:12] >= region_cfg[r].base &&
          byte_addr[31:12] <= region_cfg[r].limit) begin
        a.hit = 1;
        a.region = r;
        a.static_mode = region_cfg[r].static_mode;
        a.encrypted = region_cfg[r].encrypted;
        a.key_slot = region_cfg[r].key_slot;
        break;
      end
    end
    if (static_all) a.static_mode = 1;
    return a;
  endfunction

  function automatic bit [9:0] gshare_index(pc_t exit_pc, ghr_t ghr);
    bit [31:0] byte_addr;
    byte_addr = {exit_pc, 1'b0};
    return byte_addr[10:1] ^ ghr;
  endfunction

  function automatic bit history_bit(pc_t exit_pc);
    bit [31:0] byte_addr;
    byte_addr = {exit_pc, 1'b0};
    return ^byte_addr[4:1];
  endfunction

  // Effect of a bundle on the state before it. The return stack array is read, never written.
  function automatic pred_ckpt_t model_effect(pred_ckpt_t s, ctrl_kind_e kind, bit taken,
                                              pc_t exit_pc, pc_t seq_next);
    pred_ckpt_t n;
    n = s;
    if (kind == CTRL_BRANCH && taken) n.ghr = {s.ghr[GHR_W-2:0], history_bit(exit_pc)};
    if (kind == CTRL_CALL) begin
      n.ras_ptr = s.ras_ptr + 1;
      n.ras_top = seq_next;
    end
    if (kind == CTRL_RETURN) begin
      n.ras_ptr = s.ras_ptr - 1;
      n.ras_top = m_ras[3'(s.ras_ptr-1)];
    end
    return n;
  endfunction

  // Loop rule at one bundle end, from the spec: working outward from the innermost level, a level
  // that ends here pops on its last run (a buffered one always), and the first one that ends here
  // with runs left loops back and counts down.
  function automatic void model_loop_end(loop_stack_t s, pc_t end_pc, output bit back,
                                         output pc_t target, output loop_stack_t after,
                                         output int pops);
    back   = 0;
    target = '0;
    pops   = 0;
    for (int i = 0; i < LOOP_LEVELS; i++) begin
      if (!s[i].valid || s[i].loop_end != end_pc) break;
      if (s[i].buffered || s[i].count == 1) begin
        pops++;
      end else begin
        back   = 1;
        target = s[i].start;
        break;
      end
    end
    after = '0;
    for (int i = 0; i + pops < LOOP_LEVELS; i++) after[i] = s[i+pops];
    if (back) after[0].count = after[0].count - 1;
  endfunction

  // loop levels after a bundle leaves X
  function automatic loop_stack_t model_bundle_loops(loop_stack_t s, raw_bundle_t b, bit lbuf);
    header_t            h;
    bit          [31:0] last;
    pc_t                seq;
    bit                 back;
    pc_t                target;
    loop_stack_t        after;
    int                 pops;
    h = b.parcels[0];
    last = {b.parcels[b.len-1], b.parcels[b.len-2]};
    seq = b.pc + b.len;
    if (h.ctrl == CTRL_LOOP) begin
      loop_level_t lv;
      if (last[15:0] == 0 || last[25:16] == 0) return s;
      lv.valid = 1;
      lv.buffered = last[26] && lbuf;
      lv.start = seq;
      lv.loop_end = seq + last[25:16];
      lv.count = last[15:0];
      n_x_setup++;
      return {s[1:0], lv};
    end
    if (is_transfer(h.ctrl) && b.pred_taken) begin
      after = '0;
      for (int i = 0; i + h.loop_pop < LOOP_LEVELS; i++) after[i] = s[i+h.loop_pop];
      if (h.loop_pop != 0) n_x_pop++;
      return after;
    end
    model_loop_end(s, seq, back, target, after, pops);
    if (back) n_x_back++;
    if (pops > 0) n_x_end_pop++;
    return after;
  endfunction

  // prediction of the block in T
  function automatic void model_predict(output block_pred_t p, output pred_ckpt_t state);
    loop_stack_t lp;
    bit          found;
    bit          btb_found;
    int          shared;
    p = '0;
    state = m_t_ckpt;
    lp = m_t_ckpt.lpred;
    found = 0;
    btb_found = 0;
    for (int q = 0; q < 16; q++) begin
      pkt_addr_t   pkt;
      int          bank;
      int          set;
      pc_t         exit_pc;
      bit          back;
      pc_t         target;
      loop_stack_t after;
      int          pops;
      if (q < m_t_entry) continue;
      pkt = m_t_pkt + q / 8;
      bank = pkt[0];
      set = pkt[6:1];
      exit_pc = {pkt, 3'(q % 8)};

      // a loop end here is checked before a BTB entry on the same parcel
      model_loop_end(lp, exit_pc + 1, back, target, after, pops);
      if (back) begin
        loop_stack_t popped;
        popped = '0;
        for (int i = 0; i + pops < LOOP_LEVELS; i++) popped[i] = lp[i+pops];
        lp = popped;
        if (!found) begin
          p.exit_valid = 1;
          p.exit_second = (q >= 8);
          p.exit_parcel = q % 8;
          p.exit_kind = CTRL_NONE;
          p.exit_loop = 1;
          p.target = target;
          state = m_t_ckpt;
          state.lpred = after;
          found = 1;
          n_loop_back++;
          if (pops > 0) n_loop_shared++;
        end else begin
          n_loop_after_btb++;
        end
        break;
      end
      if (pops > 0) n_loop_pops++;
      lp = after;
      if (found) continue;

      for (int w = 0; w < 2; w++) begin
        model_entry_t e;
        bit           taken;
        bit           static_bundle;
        e = m_btb[bank][set][w];
        if (!e.valid || e.tag != pkt[18:7] || e.exit_parcel != q % 8) continue;
        // the bundle takes the mode of the packet its first parcel lies in
        static_bundle = e.two_packets ? model_attr(pkt - 1).static_mode :
            model_attr(pkt).static_mode;
        if (static_bundle) begin
          n_static_skip++;
          continue;
        end
        if (!is_transfer(e.kind)) continue;
        taken = (e.kind != CTRL_BRANCH) || (m_ctr[gshare_index(exit_pc, m_t_ckpt.ghr)] >= 2);
        if (!taken) continue;
        p.exit_valid = 1;
        p.exit_second = (q >= 8);
        p.exit_parcel = q % 8;
        p.exit_kind = e.kind;
        p.exit_loop = 0;
        p.btb_way = w;
        p.target = (e.kind == CTRL_RETURN) ? m_t_ckpt.ras_top : e.target;
        state = model_effect(m_t_ckpt, e.kind, 1, exit_pc, exit_pc + 1);
        state.lpred = lp;
        found = 1;
        break;
      end
    end
    m_seq_lpred = lp;
  endfunction

  // BTB write of the previous cycle's training, looked up then and written now
  bit           w_pending;
  bit           w_alloc;
  int           w_bank;
  int           w_set;
  int           w_way;
  model_entry_t w_entry;

  // Training moves its gshare counter in its own cycle. Its BTB way is chosen from the table with
  // the pending write applied, and the write lands one cycle later, after that cycle's
  // fetch-side invalidate.
  function automatic void model_train();
    pkt_addr_t pkt;
    int        bank;
    int        set;
    int        match;
    int        way;
    bit        inval_hits;
    bit        pend_valid;
    bit        pend_alloc;
    int        pend_bank;
    int        pend_set;
    int        pend_way;

    // pending write from the previous cycle
    pend_valid = w_pending;
    pend_alloc = w_alloc;
    pend_bank  = w_bank;
    pend_set   = w_set;
    pend_way   = w_way;
    if (w_pending) begin
      if (w_alloc) begin
        m_btb[w_bank][w_set][w_way] = w_entry;
        m_next[w_bank][w_set] = !w_way;
      end else begin
        m_btb[w_bank][w_set][w_way].valid = 0;
      end
    end
    w_pending = 0;

    // this cycle's training, looked up before this cycle's invalidate
    pkt   = train.exit_pc[30:3];
    bank  = pkt[0];
    set   = pkt[6:1];
    match = -1;
    for (int w = 1; w >= 0; w--) begin
      if (m_btb[bank][set][w].valid && m_btb[bank][set][w].tag == pkt[18:7] &&
          m_btb[bank][set][w].exit_parcel == train.exit_pc[2:0])
        match = w;
    end
    if (match >= 0) way = match;
    else if (!m_btb[bank][set][0].valid) way = 0;
    else if (!m_btb[bank][set][1].valid) way = 1;
    else way = m_next[bank][set];

    // the invalidate loses to a write of the same entry
    if (inval_valid) begin
      inval_hits = pend_valid && pend_alloc && pend_bank == int'(inval_pkt[0]) &&
                   pend_set == int'(inval_pkt[6:1]) && pend_way == int'(inval_way);
      if (!inval_hits) m_btb[inval_pkt[0]][inval_pkt[6:1]][inval_way].valid = 0;
      n_inval++;
    end

    if (!train_valid) return;
    n_train++;
    if (train.kind == CTRL_BRANCH) begin
      int i;
      i = gshare_index(train.exit_pc, train.ghr);
      if (train.taken && m_ctr[i] != 3) m_ctr[i]++;
      if (!train.taken && m_ctr[i] != 0) m_ctr[i]--;
    end
    if (train.taken && is_transfer(train.kind)) begin
      w_pending = 1;
      w_alloc = 1;
      w_bank = bank;
      w_set = set;
      w_way = way;
      w_entry.valid = 1;
      w_entry.tag = pkt[18:7];
      w_entry.exit_parcel = train.exit_pc[2:0];
      w_entry.kind = train.kind;
      w_entry.target = train.target;
      w_entry.two_packets = train.two_packets;
    end else if (!train.taken && train.btb_hit && train.kind != CTRL_BRANCH && match >= 0) begin
      w_pending = 1;
      w_alloc = 0;
      w_bank = bank;
      w_set = set;
      w_way = match;
    end
  endfunction

  function automatic void model_reset();
    foreach (m_btb[b, s, w]) m_btb[b][s][w].valid = 0;
    foreach (m_next[b, s]) m_next[b][s] = 0;
    w_pending = 0;
    foreach (m_ctr[i]) m_ctr[i] = 2;
    foreach (m_ras[i]) m_ras[i] = '0;
    foreach (m_commit[i]) m_commit[i] = '0;
    m_commit_ptr = '0;
    m_started = 0;
    m_parked = 0;
    m_pending = 0;
    m_defer = 0;
    m_defer_seen = 0;
    m_wait_used.delete();
    m_wait_id.delete();
    m_park_id = -1;
    m_loop_id = -1;
    m_next_id = 0;
    m_t_valid = 0;
    m_t_pkt = '0;
    m_t_entry = '0;
    m_t_ckpt = '0;
    m_pred_valid = 0;
    m_pred = '0;
    m_pred_state = '0;
    m_seq_lpred = '0;
    m_x_lpred = '0;
  endfunction

  // expected outputs of this cycle
  bit e_t_valid;
  bit e_kill;
  bit e_deferring;

  task automatic check_outputs();
    m_t_attr[0] = model_attr(m_t_pkt);
    m_t_attr[1] = model_attr(m_t_pkt + 1);
    e_deferring = m_defer && !(m_defer_seen && !hold && !limit_hold);
    e_t_valid = m_t_valid && (!m_parked || ((wake || m_pending) && !e_deferring)) && !hold;
    e_kill = m_pred_valid && m_pred.exit_valid;
    if (park_deferred !== e_deferring || wake_pending !== m_pending || x_lpred !== m_x_lpred) begin
      errors++;
      if (errors < 20)
        $error(
            "cycle %0d: deferred/wake pending %b%b, expected %b%b, x levels %h, expected %h",
            cycle,
            park_deferred,
            wake_pending,
            e_deferring,
            m_pending,
            x_lpred,
            m_x_lpred
        );
    end
    if (t_valid !== e_t_valid || t_kill !== e_kill || pred_valid !== m_pred_valid ||
        held !== (!m_started || m_parked) || parked !== m_parked) begin
      errors++;
      if (errors < 20)
        $error(
            "cycle %0d: valid/kill/pred/held %b%b%b%b, expected %b%b%b%b",
            cycle,
            t_valid,
            t_kill,
            pred_valid,
            held,
            e_t_valid,
            e_kill,
            m_pred_valid,
            !m_started || m_parked
        );
    end
    if (m_t_valid && (t_block.pkt !== m_t_pkt || t_block.entry !== m_t_entry ||
                      t_block.ckpt !== m_t_ckpt || t_block.attr[0] !== m_t_attr[0] ||
                      t_block.attr[1] !== m_t_attr[1])) begin
      errors++;
      if (errors < 20)
        $error(
            "cycle %0d: T block %h/%0d ckpt %h attr %h %h, expected %h/%0d ckpt %h attr %h %h",
            cycle,
            t_block.pkt,
            t_block.entry,
            t_block.ckpt,
            t_block.attr[0],
            t_block.attr[1],
            m_t_pkt,
            m_t_entry,
            m_t_ckpt,
            m_t_attr[0],
            m_t_attr[1]
        );
    end
    if (m_pred_valid && pred !== m_pred) begin
      errors++;
      if (errors < 20) $error("cycle %0d: prediction %p, expected %p", cycle, pred, m_pred);
    end
  endtask

  // new record at the young end, its id returned
  function automatic int model_push(bit used);
    m_wait_used.push_back(used);
    m_wait_id.push_back(m_next_id);
    m_next_id++;
    return m_next_id - 1;
  endfunction

  function automatic void model_mark(int id);
    foreach (m_wait_id[i]) if (m_wait_id[i] == id) m_wait_used[i] = 1;
  endfunction

  // model state update at the clock edge
  task automatic model_step();
    bit          restart_valid;
    restart_t    r;
    bit          accept;
    block_pred_t p;
    pred_ckpt_t  p_state;
    pred_ckpt_t  live;
    pred_ckpt_t  restored;
    pred_ckpt_t  base;
    bit          use_live;
    loop_stack_t seq_lpred;
    bit          taken;

    restart_valid = exe_valid || (fix_valid && m_started);
    r = exe_valid ? exe : fix;

    // resolved calls and returns, which an execute redirect copies back whole
    if (resolve_valid && resolve.apply && resolve.kind == CTRL_CALL) begin
      m_commit_ptr++;
      m_commit[m_commit_ptr] = resolve.seq_next;
    end else if (resolve_valid && resolve.apply && resolve.kind == CTRL_RETURN) begin
      m_commit_ptr--;
    end
    accept = e_t_valid && t_ready && !e_kill && !restart_valid;
    live = e_kill ? m_pred_state : m_t_ckpt;

    // Nothing unresolved: the oldest bundle not delivered gives the history and return stack, and
    // the live state stays only when the front end holds nothing. Loop levels come with the restart.
    use_live = r.keep_live && !oldest_valid;
    base = r.keep_live ? oldest_ckpt : r.ckpt;
    if (use_live) restored = live;
    else if (r.apply) restored = model_effect(r.ckpt, r.kind, r.taken, r.exit_pc, r.seq_next);
    else restored = base;
    restored.lpred = r.ckpt.lpred;
    if (exe_valid && exe_redirect) begin
      restored.ras_ptr = m_commit_ptr;
      restored.ras_top = m_commit[m_commit_ptr];
    end
    if (restart_valid && r.keep_live && oldest_valid) n_oldest++;

    if (hold) n_hold++;
    if (accept) begin
      n_accept++;
      model_predict(p, p_state);
      seq_lpred = m_seq_lpred;
      if (p.exit_valid) begin
        n_kill++;
        if (p.exit_second) n_kill_second++;
        if (p.exit_kind == CTRL_RETURN) n_return++;
        if (p.exit_kind == CTRL_CALL) n_call++;
        if (p.exit_kind == CTRL_BRANCH) n_branch_taken++;
        if (!p.exit_second && p.exit_parcel < m_t_entry) n_entry_skip++;
      end
    end

    // return stack writes: a predicted call is written in the cycle its target is loaded
    if (exe_valid && exe_redirect) begin
      m_ras = m_commit;
    end else if (restart_valid && !use_live) begin
      m_ras[base.ras_ptr] = base.ras_top;
      if (r.apply && r.kind == CTRL_CALL) m_ras[3'(r.ckpt.ras_ptr+1)] = r.seq_next;
    end else if (e_kill && m_pred.exit_kind == CTRL_CALL) begin
      m_ras[m_pred_state.ras_ptr] = m_pred_state.ras_top;
    end

    // Parked wait bundles not completed yet, and whether each has been released. A release marks
    // the record of its own park, and one in the cycle of a restart is marked before the restart
    // drops it.
    taken = 0;
    begin
      bit given_back;
      bit defer_begin;
      bit released;
      defer_begin = m_defer && m_defer_seen && !hold && !limit_hold;
      released = m_parked && (wake || m_pending) && !e_deferring;
      if (wait_resolved) begin
        if (m_wait_id[0] == m_park_id) m_park_id = -1;
        if (m_wait_id[0] == m_loop_id) m_loop_id = -1;
        void'(m_wait_used.pop_front());
        void'(m_wait_id.pop_front());
      end
      if (defer_begin) begin
        m_park_id = model_push(0);
        n_defer_begin++;
        if (m_pending) n_defer_latched++;
      end
      if (released) model_mark(m_park_id);
      if (loop_release && !loop_park) begin
        model_mark(m_loop_id);
        n_loop_release++;
      end
      given_back = 0;
      if (exe_valid && exe_redirect) begin
        foreach (m_wait_used[i]) given_back |= m_wait_used[i];
        given_back |= loop_park && loop_release;
        m_wait_used.delete();
        m_wait_id.delete();
        m_park_id = -1;
        m_loop_id = -1;
      end else if (exe_valid && wait_dropped && !m_defer) begin
        // a loop restart drops only the parked wait bundle in X, the youngest one
        if (m_wait_used.size() > 0) begin
          given_back = m_wait_used.pop_back();
          if (m_wait_id[$] == m_park_id) m_park_id = -1;
          if (m_wait_id[$] == m_loop_id) m_loop_id = -1;
          void'(m_wait_id.pop_back());
        end
        n_wait_dropped++;
      end else begin
        if (fix_valid && fix.park && m_started && !exe_valid) begin
          m_park_id = park_defer ? -1 : model_push(0);
        end
        if (loop_park) begin
          m_loop_id = model_push(loop_release);
          n_loop_park++;
        end
      end
      // A loop restart that parks holds for the wait bundle it delivers, the youngest one, and not
      // at all when that bundle's park has been released.
      if (exe_valid && !exe_redirect && exe.park) begin
        m_park_id = (m_wait_id.size() > 0) ? m_wait_id[$] : -1;
        taken = (m_wait_used.size() > 0) && m_wait_used[$];
        n_restart_park++;
        if (taken) n_restart_taken++;
      end
      if (exe_valid && given_back) n_given_back++;
      if (m_parked && (wake || m_pending) && !e_deferring) begin
        if (wake) n_release_now++;
        else n_release_pending++;
        m_pending = 0;
        if (!restart_valid) m_parked = 0;
      end else if (wake) begin
        m_pending = 1;
      end else if (wake_clear) begin
        m_pending = 0;
      end
      if (exe_valid && given_back) m_pending = 1;
    end
    if (restart_valid) begin
      m_defer = fix_valid && fix.park && m_started && !exe_valid && park_defer;
      m_defer_seen = m_defer && hold;
    end else if (m_defer && m_defer_seen && !hold && !limit_hold) begin
      m_defer = 0;
      m_defer_seen = 0;
    end else if (m_defer && hold) begin
      m_defer_seen = 1;
    end
    if (restart_valid) m_parked = r.park && !taken;
    if (exe_valid) m_started = 1;

    // T register
    if (restart_valid) begin
      if (r.keep_live) n_keep_live++;
      if (r.apply) n_apply++;
      if (r.park) n_park++;
      if (exe_valid) n_exe++;
      else n_fix++;
      m_t_valid = 1;
      m_t_pkt   = r.target[30:3];
      m_t_entry = r.target[2:0];
      m_t_ckpt  = restored;
    end else if (e_kill) begin
      m_t_valid = 1;
      m_t_pkt   = m_pred.target[30:3];
      m_t_entry = m_pred.target[2:0];
      m_t_ckpt  = m_pred_state;
    end else if (accept) begin
      m_t_pkt = m_t_pkt + 2;
      m_t_entry = 0;
      m_t_ckpt.lpred = seq_lpred;
    end
    if (m_t_attr[0].hit) n_attr_hit++;
    if (m_t_attr[0].in_tcm != m_t_attr[1].in_tcm) n_attr_tcm++;

    // registered prediction
    m_pred_valid = accept;
    if (accept) begin
      m_pred = p;
      m_pred_state = p_state;
    end

    // loop levels in fetch order, before the bundle in X
    if (exe_valid) m_x_lpred = exe.ckpt.lpred;
    else if (x_move && x_bundle.fault == FAULT_NONE)
      m_x_lpred = model_bundle_loops(m_x_lpred, x_bundle, x_bundle.lbuf_en);

    model_train();
  endtask

  // stimulus

  // weights in percent, changed per phase
  int w_exe, w_fix, w_train, w_inval, w_wake, w_ready, w_park, w_far, w_hold, w_loops;

  function automatic pc_t window_pc();
    pkt_addr_t pkt;
    pkt = WINDOW_PKT + $urandom_range(WINDOW_PKTS - 1);
    // same set, other tag
    if ($urandom_range(99) < 5) pkt = pkt + 28'h80;
    if ($urandom_range(99) < w_far) pkt = $urandom;
    return {pkt, 3'($urandom)};
  endfunction

  // Nested levels, innermost first, with ends inside the window. A few outer levels end before an
  // inner one, which the rule must skip.
  function automatic loop_stack_t random_lpred();
    loop_stack_t l;
    int          depth;
    pc_t         start;
    pc_t         loop_end;
    l = '0;
    if ($urandom_range(99) >= w_loops) return l;
    depth = $urandom_range(1, LOOP_LEVELS);
    start = window_pc();
    loop_end = start + $urandom_range(20, 120);
    for (int i = depth - 1; i >= 0; i--) begin
      l[i].valid = 1;
      l[i].buffered = ($urandom_range(99) < 15);
      l[i].start = start;
      l[i].loop_end = loop_end;
      l[i].count = ($urandom_range(99) < 40) ? 1 : $urandom_range(2, 4);
      // the next inner level: same end, or a body inside this one
      if ($urandom_range(99) < 30) begin
        start = start + $urandom_range(0, 3);
      end else begin
        start = start + $urandom_range(1, 10);
        loop_end = ($urandom_range(99) < 5) ? loop_end + 4 :
            start + $urandom_range(4, loop_end - start);
      end
    end
    return l;
  endfunction

  function automatic pred_ckpt_t random_ckpt();
    pred_ckpt_t c;
    c.ghr = $urandom;
    c.ras_ptr = $urandom;
    c.ras_top = window_pc();
    c.lpred = random_lpred();
    return c;
  endfunction

  // A bundle leaving X. Its end often meets a level end, so that loop-backs and pops occur.
  function automatic raw_bundle_t random_x_bundle();
    raw_bundle_t b;
    header_t     h;
    int          k;
    b = '0;
    b.len = $urandom_range(2, 9);
    b.pc = window_pc();
    if ((m_x_lpred[0].valid || m_x_lpred[1].valid) && $urandom_range(99) < 50) begin
      b.pc = (m_x_lpred[0].valid ? m_x_lpred[0].loop_end : m_x_lpred[1].loop_end) - b.len;
    end
    h = $urandom;
    h.wait_kind = WAIT_NONE;
    k = $urandom_range(99);
    if (k < 40) h.ctrl = CTRL_NONE;
    else if (k < 60) h.ctrl = CTRL_LOOP;
    else h.ctrl = ctrl_kind_e'($urandom_range(1, 5));
    for (int i = 0; i < MAX_PARCELS; i++) b.parcels[i] = $urandom;
    b.parcels[0] = h;
    if (h.ctrl == CTRL_LOOP) begin
      b.parcels[b.len-2] = $urandom_range(0, 4);
      b.parcels[b.len-1] = {5'd0, 1'($urandom), 10'($urandom_range(0, 60))};
    end
    b.pred_taken = $urandom_range(1);
    b.fault = ($urandom_range(99) < 5) ? FAULT_LOOP : FAULT_NONE;
    b.lbuf_en = lbuf_en;
    return b;
  endfunction

  function automatic restart_t random_restart(bit allow_park);
    restart_t    r;
    int unsigned len;
    r = '0;
    r.target = window_pc();
    r.park = allow_park && ($urandom_range(99) < w_park);
    r.keep_live = ($urandom_range(99) < 15);
    r.ckpt = random_ckpt();
    // enter a loop body, so the FTG goes round it
    if (r.ckpt.lpred[0].valid && $urandom_range(99) < 60) begin
      r.target = r.ckpt.lpred[0].start + $urandom_range(0, 6);
    end
    r.apply = $urandom_range(1);
    r.kind = ctrl_kind_e'($urandom_range(7));
    r.taken = $urandom_range(1);
    r.pc = window_pc();
    len = $urandom_range(2, 9);
    r.seq_next = r.pc + len;
    r.exit_pc = r.pc + len - 1;
    r.lstack = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    r.target_second = r.target[30:3] + 1;
    r.target_third = r.target[30:3] + 2;
    return r;
  endfunction

  function automatic train_t random_train();
    train_t t;
    int     k;
    k = $urandom_range(99);
    if (k < 40) t.kind = CTRL_BRANCH;
    else if (k < 55) t.kind = CTRL_JUMP;
    else if (k < 70) t.kind = CTRL_CALL;
    else if (k < 85) t.kind = CTRL_RETURN;
    else if (k < 95) t.kind = CTRL_INDIRECT;
    else t.kind = CTRL_NONE;
    t.taken = ($urandom_range(99) < 70);
    t.exit_pc = window_pc();
    // mostly the history the FTG holds now, so counters that matter move
    t.ghr = ($urandom_range(99) < 70) ? m_t_ckpt.ghr : ghr_t'($urandom);
    t.target = window_pc();
    t.btb_hit = $urandom_range(1);
    t.btb_way = $urandom_range(1);
    t.two_packets = ($urandom_range(99) < 20);
    return t;
  endfunction

  task automatic random_regions();
    for (int r = 0; r < REGIONS; r++) begin
      bit [19:0] page_lo;
      page_lo = (TCM_BASE >> 12) - 2 + $urandom_range(3);
      region_cfg[r].base = page_lo;
      region_cfg[r].limit = page_lo + $urandom_range(2) - ($urandom_range(9) == 0 ? 2 : 0);
      region_cfg[r].enable = ($urandom_range(99) < 60);
      region_cfg[r].static_mode = ($urandom_range(99) < 20);
      region_cfg[r].encrypted = $urandom_range(1);
      region_cfg[r].key_slot = $urandom_range(1);
      region_cfg[r].nonce = $urandom;
    end
  endtask

  task automatic idle_inputs();
    exe_valid = 0;
    exe = '0;
    exe_redirect = 0;
    resolve_valid = 0;
    resolve = '0;
    fix_valid = 0;
    fix = '0;
    train_valid = 0;
    train = '0;
    inval_valid = 0;
    inval_pkt = '0;
    inval_way = 0;
    wake = 0;
    wake_clear = 0;
    wait_resolved = 0;
    wait_dropped = 0;
    park_defer = 0;
    loop_park = 0;
    loop_release = 0;
    t_ready = 1;
    oldest_valid = 0;
    oldest_ckpt = '0;
    hold = 0;
    limit_hold = 0;
    x_move = 0;
    x_bundle = '0;
  endtask

  task automatic random_inputs();
    bit held_before;
    bit limit_before;
    held_before  = hold;
    limit_before = limit_hold;
    idle_inputs();
    exe_valid = ($urandom_range(999) < w_exe * 10);
    exe = random_restart(0);
    // most execute restarts come from the core, the rest are loop restarts
    exe_redirect = exe_valid && ($urandom_range(99) < 70);
    // a loop restart parks when it delivers a wait bundle
    exe.park = exe_valid && !exe_redirect && ($urandom_range(99) < w_park);
    resolve_valid = ($urandom_range(99) < 40);
    resolve = random_restart(0);
    resolve.apply = ($urandom_range(99) < 80);
    fix_valid = ($urandom_range(999) < w_fix * 10);
    fix = random_restart(1);
    train_valid = ($urandom_range(99) < w_train);
    train = random_train();
    inval_valid = ($urandom_range(99) < w_inval);
    inval_pkt = window_pc() >> 3;
    inval_way = $urandom_range(1);
    wake = ($urandom_range(99) < w_wake);
    wait_resolved = (m_wait_used.size() > 0) && ($urandom_range(3) == 0);
    wait_dropped = (m_wait_used.size() > 0) && ($urandom_range(1) == 0);
    loop_park = (m_wait_used.size() < 12) && ($urandom_range(99) < 2);
    // the loop unit releases only its own replayed park, never one the FTG holds after a restart
    loop_release = loop_park ? ($urandom_range(1) == 1) :
        ((m_loop_id >= 0) && (m_loop_id != m_park_id) && ($urandom_range(99) < 2));
    park_defer = ($urandom_range(99) < 30);
    if (m_wait_used.size() >= 16) exe_valid = 1;
    t_ready = ($urandom_range(99) < w_ready);
    wake_clear = ($urandom_range(99) < 2);
    oldest_valid = $urandom_range(1);
    oldest_ckpt = random_ckpt();
    // replay holds come in runs
    hold = held_before ? ($urandom_range(99) < 85) : ($urandom_range(999) < w_hold * 10);
    // so do stops at the in-flight limit
    limit_hold = limit_before ? ($urandom_range(99) < 70) : ($urandom_range(99) < 3);
    x_move = ($urandom_range(99) < 50);
    x_bundle = random_x_bundle();
    if ($urandom_range(199) == 0) lbuf_en = !lbuf_en;
    if ($urandom_range(499) == 0) static_all = !static_all;
    if ($urandom_range(299) == 0) random_regions();
  endtask

  // One cycle: inputs after the falling edge, check and model before the rising edge. The cycle's
  // work runs in the process below, and step only hands it over and waits for it, so that Verilator,
  // which copies a task's body into every call, builds the model once rather than at each of the
  // many calls of the directed tests.
  bit step_random;
  int step_asked = 0;
  int step_done = 0;

  task automatic step(bit randomize_inputs);
    step_random = randomize_inputs;
    step_asked++;
    wait (step_done == step_asked);
  endtask

  initial begin
    forever begin
      wait (step_done != step_asked);
      @(negedge clk);
      if (step_random) random_inputs();
      #1;
      if (rst_n) begin
        check_outputs();
        model_step();
      end else begin
        model_reset();
      end
      step_done = step_asked;
    end
  end

  task automatic do_reset(int cycles);
    rst_n = 0;
    idle_inputs();
    repeat (cycles) step(0);
    rst_n = 1;
    n_resets++;
  endtask

  // directed checks with expected values written out

  task automatic expect_true(bit cond, string what);
    if (!cond) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic restart_t jump_to(pc_t target);
    restart_t r;
    r = '0;
    r.target = target;
    r.target_second = target[30:3] + 1;
    r.target_third = target[30:3] + 2;
    r.ckpt = '0;
    return r;
  endfunction

  task automatic directed();
    pc_t       base_pc;
    pkt_addr_t base_pkt;
    base_pkt = WINDOW_PKT + 40;
    base_pc = {base_pkt, 3'd0};
    w_far = 0;

    // nothing before the first execute restart
    do_reset(3);
    for (int i = 0; i < 5; i++) begin
      next_edge();
      step(0);
      expect_true(!t_valid && held, "T idle and held after reset");
    end

    // sequential blocks after the first restart, no kills on an empty BTB
    next_edge();
    wake = 0;
    exe_valid = 1;
    exe = jump_to(base_pc + 5);
    step(0);
    next_edge();
    exe_valid = 0;
    step(0);
    expect_true(t_valid && !held && t_block.pkt == base_pkt && t_block.entry == 5,
                "restart block in T");
    step(0);
    expect_true(t_valid && !t_kill && t_block.pkt == base_pkt + 2 && t_block.entry == 0,
                "sequential block in T");

    // a jump ending in parcel 6 of the second packet, target in another block
    next_edge();
    train_valid = 1;
    train = '{
        kind: CTRL_JUMP,
        taken: 1,
        exit_pc: {base_pkt + 28'd1, 3'd6},
        target: base_pc + 100,
        ghr: '0,
        btb_hit: 0,
        btb_way: 0,
        two_packets: 0
    };
    step(0);
    next_edge();
    train_valid = 0;
    exe_valid = 1;
    exe = jump_to(base_pc);
    step(0);
    next_edge();
    exe_valid = 0;
    step(0);
    expect_true(t_valid && t_block.pkt == base_pkt && !t_kill, "jump block in T");
    step(0);
    expect_true(
        t_kill && pred_valid && pred.exit_valid && pred.exit_second &&
                pred.exit_parcel == 6 && pred.exit_kind == CTRL_JUMP &&
                pred.target == base_pc + 100,
        "jump predicted, sequential block killed");
    step(0);
    expect_true(
        t_valid && !t_kill && t_block.pkt == (base_pc + 100) >> 3 &&
                t_block.entry == 3'(base_pc + 100),
        "jump target in T one cycle after the kill");

    // an entry before the entry parcel is not used
    next_edge();
    exe_valid = 1;
    exe = jump_to({base_pkt + 28'd1, 3'd7});
    step(0);
    next_edge();
    exe_valid = 0;
    step(0);
    step(0);
    expect_true(pred_valid && !pred.exit_valid, "exit before the entry parcel ignored");

    // static mode hides the BTB
    next_edge();
    static_all = 1;
    exe_valid = 1;
    exe = jump_to(base_pc);
    step(0);
    next_edge();
    exe_valid = 0;
    step(0);
    expect_true(t_block.attr[0].static_mode && t_block.attr[1].static_mode, "static attribute");
    step(0);
    expect_true(pred_valid && !t_kill, "no prediction in static mode");
    next_edge();
    static_all = 0;

    // park on a front-end restart, wake while parked
    fix_valid = 1;
    fix = jump_to(base_pc + 40);
    fix.park = 1;
    step(0);
    next_edge();
    fix_valid = 0;
    repeat (3) begin
      step(0);
      expect_true(!t_valid && held, "parked");
    end
    next_edge();
    wake = 1;
    step(0);
    expect_true(t_valid, "released in the wake cycle");
    next_edge();
    wake = 0;
    step(0);
    expect_true(!held, "not held after the wake");

    // a wake before the park releases it in its first parked cycle
    next_edge();
    wake = 1;
    step(0);
    next_edge();
    wake = 0;
    step(0);
    next_edge();
    fix_valid = 1;
    fix = jump_to(base_pc + 60);
    fix.park = 1;
    step(0);
    next_edge();
    fix_valid = 0;
    step(0);
    expect_true(t_valid && held && t_block.pkt == (base_pc + 60) >> 3,
                "pending wake releases the park");
    step(0);
    expect_true(!held, "not held after the pending wake");
  endtask

  function automatic loop_level_t level(pc_t start, pc_t loop_end, int count, bit buffered);
    loop_level_t l;
    l.valid = 1;
    l.buffered = buffered;
    l.start = start;
    l.loop_end = loop_end;
    l.count = count;
    return l;
  endfunction

  task automatic restart_in_loop(pc_t target, loop_stack_t levels);
    next_edge();
    exe_valid = 1;
    exe = jump_to(target);
    exe.ckpt.lpred = levels;
    step(0);
    next_edge();
    exe_valid = 0;
    step(0);
  endtask

  // Loop predictor cases. Addresses are parcels from base, a block covers two packets
  // (16 parcels) from its entry packet, and a level's exit parcel is the one before its end.
  task automatic directed_loops();
    pc_t         base;
    loop_stack_t levels;
    base  = {WINDOW_PKT + 28'd8, 3'd0};
    w_far = 0;
    $display("cycle %0d: directed loop cases", cycle);

    // one level, three runs, end at base+14: exit in the second packet, parcel 5
    levels = '0;
    levels[0] = level(base + 2, base + 14, 3, 0);
    restart_in_loop(base + 2, levels);
    expect_true(t_valid && t_block.entry == 2 && t_block.ckpt.lpred == levels, "loop entry in T");
    step(0);
    expect_true(
        t_kill && pred.exit_valid && pred.exit_loop && pred.exit_second && pred.exit_parcel == 5 &&
        pred.exit_kind == CTRL_NONE && pred.target == base + 2,
        "first loop-back predicted");
    step(0);
    expect_true(t_block.pkt == base[30:3] && t_block.entry == 2 && t_block.ckpt.lpred[0].count == 2,
                "loop start in T with count two");
    step(0);
    expect_true(t_kill && pred.exit_loop && pred.target == base + 2, "second loop-back predicted");
    step(0);
    expect_true(t_block.ckpt.lpred[0].count == 1, "count one after the second loop-back");
    step(0);
    expect_true(pred_valid && !pred.exit_valid && !t_kill, "last run falls through");
    expect_true(!t_block.ckpt.lpred[0].valid && t_block.pkt == base[30:3] + 2,
                "level popped in the sequential block");

    // three levels sharing end base+28 with counts 1, 1 and 2: both inner levels pop and the outer
    // one loops back from the second packet, parcel 3
    levels = '0;
    levels[0] = level(base + 17, base + 28, 1, 0);
    levels[1] = level(base + 16, base + 28, 1, 0);
    levels[2] = level(base + 10, base + 28, 2, 0);
    restart_in_loop(base + 16, levels);
    step(0);
    expect_true(
        t_kill && pred.exit_loop && pred.exit_second && pred.exit_parcel == 3 &&
                pred.target == base + 10,
        "shared end loops back the outer level");
    step(0);
    expect_true(t_block.ckpt.lpred[0] == level(base + 10, base + 28, 1, 0
                ) && !t_block.ckpt.lpred[1].valid && !t_block.ckpt.lpred[2].valid,
                "inner levels popped, outer counted down");

    // an inner level on its last run ends at base+36 (parcel 3), and the outer level with two runs
    // loops back from base+43 (second packet, parcel 2) in the same block
    levels = '0;
    levels[0] = level(base + 34, base + 36, 1, 0);
    levels[1] = level(base + 33, base + 44, 2, 0);
    restart_in_loop(base + 33, levels);
    step(0);
    expect_true(
        t_kill && pred.exit_loop && pred.exit_second && pred.exit_parcel == 3 &&
                pred.target == base + 33,
        "outer loop-back after the inner level popped");
    step(0);
    expect_true(t_block.ckpt.lpred[0] == level(base + 33, base + 44, 1, 0
                ) && !t_block.ckpt.lpred[1].valid, "one level left after the block");

    // a buffered level acts as its last run: it pops and the block falls through
    levels = '0;
    levels[0] = level(base + 49, base + 52, 5, 1);
    restart_in_loop(base + 48, levels);
    step(0);
    expect_true(pred_valid && !pred.exit_valid, "buffered level falls through");
    expect_true(!t_block.ckpt.lpred[0].valid, "buffered level popped at its end");

    // a BTB jump at base+69 ends the block before the loop end at base+76; the inner level that
    // ends at base+67 has popped by then and the outer level keeps its count
    next_edge();
    train_valid = 1;
    train = '{
        kind: CTRL_JUMP,
        taken: 1,
        exit_pc: base + 69,
        target: base + 200,
        ghr: '0,
        btb_hit: 0,
        btb_way: 0,
        two_packets: 0
    };
    step(0);
    next_edge();
    train_valid = 0;
    step(0);
    levels = '0;
    levels[0] = level(base + 65, base + 67, 1, 0);
    levels[1] = level(base + 64, base + 76, 4, 0);
    restart_in_loop(base + 64, levels);
    step(0);
    expect_true(
        t_kill && !pred.exit_loop && pred.exit_kind == CTRL_JUMP && !pred.exit_second &&
                pred.exit_parcel == 5 && pred.target == base + 200,
        "BTB exit before the loop end");
    step(0);
    expect_true(t_block.ckpt.lpred[0] == level(base + 64, base + 76, 4, 0
                ) && !t_block.ckpt.lpred[1].valid, "count kept past a BTB exit");

    // while the replay holds, nothing is looked up or offered
    next_edge();
    hold = 1;
    step(0);
    expect_true(!t_valid, "no lookup while held");
    step(0);
    expect_true(!t_valid, "still held");
    next_edge();
    hold = 0;
    step(0);
    expect_true(t_valid, "offered again after the hold");

    // nothing unresolved: the oldest bundle not delivered gives the history, the restart the levels
    next_edge();
    exe_valid = 1;
    exe = jump_to(base + 90);
    exe.keep_live = 1;
    exe.ckpt.lpred[0] = level(base + 90, base + 100, 2, 0);
    oldest_valid = 1;
    oldest_ckpt = '0;
    oldest_ckpt.ghr = 10'h155;
    oldest_ckpt.ras_ptr = 3'd5;
    step(0);
    next_edge();
    exe_valid = 0;
    oldest_valid = 0;
    step(0);
    expect_true(
        t_block.ckpt.ghr == 10'h155 && t_block.ckpt.ras_ptr == 3'd5 &&
                t_block.ckpt.lpred[0] == level(
        base + 90, base + 100, 2, 0), "oldest checkpoint restored with the restart's levels");
    expect_true(x_lpred[0] == level(base + 90, base + 100, 2, 0), "X-order levels restored");

    // a setup leaving X pushes its level: count 7, body of 12 parcels, buffered as it was cut with
    // LBUF_EN set
    next_edge();
    x_move = 1;
    x_bundle = '0;
    x_bundle.pc = base + 120;
    x_bundle.len = 3;
    x_bundle.lbuf_en = 1;
    x_bundle.parcels[0] = 16'h0180;
    x_bundle.parcels[1] = 16'h0007;
    x_bundle.parcels[2] = 16'h040C;
    step(0);
    next_edge();
    x_move = 0;
    step(0);
    expect_true(x_lpred[0] == level(base + 123, base + 135, 7, 1) && x_lpred[1] == level(
                base + 90, base + 100, 2, 0), "setup pushed in fetch order");

    // the loop-end bundle of that level counts it down
    next_edge();
    x_move = 1;
    x_bundle = '0;
    x_bundle.pc = base + 131;
    x_bundle.len = 4;
    step(0);
    next_edge();
    x_move = 0;
    step(0);
    expect_true(x_lpred[0] == level(base + 90, base + 100, 2, 0) && !x_lpred[1].valid,
                "buffered level popped at its end in fetch order");
  endtask

  // An execute redirect copies back the return stack as resolved, entries below the top included.
  task automatic directed_restore();
    pc_t base;
    base = {WINDOW_PKT + 28'd20, 3'd0};
    do_reset(2);
    for (int i = 0; i < 2; i++) begin
      next_edge();
      resolve_valid = 1;
      resolve = '0;
      resolve.apply = 1;
      resolve.kind = CTRL_CALL;
      resolve.seq_next = base + 10 * (i + 1);
      step(0);
    end
    next_edge();
    resolve_valid = 0;
    exe_valid = 1;
    exe_redirect = 1;
    exe = jump_to(base + 100);
    exe.ckpt.ras_ptr = 3'd6;
    exe.ckpt.ras_top = base + 77;
    step(0);
    next_edge();
    exe_valid = 0;
    exe_redirect = 0;
    step(0);
    expect_true(t_block.ckpt.ras_ptr == 3'd2 && t_block.ckpt.ras_top == base + 20,
                "execute redirect takes the resolved return stack");

    // a return corrected in X then pops to the entry below, which the copy brought back
    next_edge();
    fix_valid = 1;
    fix = jump_to(base + 120);
    fix.ckpt.ras_ptr = 3'd2;
    fix.ckpt.ras_top = base + 20;
    fix.apply = 1;
    fix.kind = CTRL_RETURN;
    fix.taken = 1;
    step(0);
    next_edge();
    fix_valid = 0;
    step(0);
    expect_true(t_block.ckpt.ras_ptr == 3'd1 && t_block.ckpt.ras_top == base + 10,
                "entry below the top restored by the copy");
  endtask

  // A bundle takes the mode of the packet its first parcel lies in. The jump below ends in parcel 2
  // of the first packet of page 0x20 and starts in the last packet of page 0x1f.
  task automatic directed_static_boundary();
    pc_t exit_pc;
    exit_pc = {28'h0002000, 3'd2};
    do_reset(2);
    next_edge();
    train_valid = 1;
    train = '{
        kind: CTRL_JUMP,
        taken: 1,
        exit_pc: exit_pc,
        target: exit_pc + 300,
        ghr: '0,
        btb_hit: 0,
        btb_way: 0,
        two_packets: 1
    };
    step(0);
    next_edge();
    train_valid = 0;
    step(0);
    for (int static_page = 0; static_page < 2; static_page++) begin
      // first the page where the bundle starts is static, then the page where it ends
      next_edge();
      region_cfg = '0;
      region_cfg[0].enable = 1;
      region_cfg[0].static_mode = 1;
      region_cfg[0].base = static_page ? 20'h00020 : 20'h0001f;
      region_cfg[0].limit = region_cfg[0].base;
      exe_valid = 1;
      exe = jump_to({28'h0001fff, 3'd0});
      step(0);
      next_edge();
      exe_valid = 0;
      step(0);
      step(0);
      if (static_page == 0) begin
        expect_true(pred_valid && !pred.exit_valid,
                    "bundle starting in a static page not predicted");
      end else begin
        expect_true(pred_valid && pred.exit_valid && pred.exit_second && pred.exit_parcel == 2,
                    "bundle starting in a dynamic page predicted");
      end
    end
    next_edge();
    region_cfg = '0;
    step(0);
  endtask

  // A wait bundle that is the fall-through of a replay parks the FTG from X before the replay.
  // Its park begins once the replay hold ends, so a wake before that is latched, and a redirect
  // that drops the bundle gives the latched wake back. The wake comes before the replay, in one of
  // its last three cycles, in the cycle the park begins or not at all, and the redirect in the last
  // replay cycle or in one of the first three cycles of the park.
  localparam int REPLAY_CYCLES = 6;

  task automatic replay_wake_case(bit latch_before, int wake_at, int redirect_at, int limit_cycles);
    pc_t base_pc;
    bit  expect_latch;
    bit  redirected;
    bit  limit_pending;
    base_pc = {WINDOW_PKT + 28'd60, 3'd0};
    redirected = 0;
    // a wake in the first parked cycle releases the park, so a redirect from then on gives it back
    expect_latch = latch_before || ((wake_at >= 0) && (wake_at <= 3)) ||
        ((wake_at == 4) && (redirect_at >= 1));
    do_reset(2);
    next_edge();
    exe_valid = 1;
    exe = jump_to(base_pc);
    step(0);
    next_edge();
    exe_valid = 0;
    step(0);
    if (latch_before) begin
      next_edge();
      wake = 1;
      step(0);
      next_edge();
      wake = 0;
      step(0);
      expect_true(wake_pending, "wake latched while running");
    end

    // the fall-through wait bundle reaches X while the loop end waits in D
    next_edge();
    fix_valid = 1;
    fix = jump_to(base_pc + 80);
    fix.park = 1;
    park_defer = 1;
    step(0);
    next_edge();
    fix_valid = 0;
    park_defer = 0;
    wake = (wake_at == 0);
    step(0);
    expect_true(parked && park_deferred && !t_valid, "park deferred before the replay");

    // replay
    for (int i = 0; i < REPLAY_CYCLES; i++) begin
      next_edge();
      hold = 1;
      wake = (wake_at >= 1) && (wake_at <= 3) && (i == REPLAY_CYCLES - 4 + wake_at);
      exe_valid = (redirect_at == 0) && (i == REPLAY_CYCLES - 1);
      exe_redirect = exe_valid;
      if (exe_valid) exe = jump_to(base_pc + 200);
      step(0);
      if (!exe_valid) begin
        expect_true(park_deferred && !t_valid && (wake_pending == (latch_before ||
                    (wake_at >= 0 && wake_at <= 3 && (wake_at == 0 || i > REPLAY_CYCLES - 4 + wake_at)))),
                    "wake latched during the replay");
      end
      redirected = exe_valid;
    end

    // The in-flight limit can keep the fall-through from being presented after the replay, and
    // the park waits for that too.
    for (int i = 0; (i < limit_cycles) && !redirected; i++) begin
      next_edge();
      if (i == 0) limit_pending = wake_pending;
      hold = 0;
      limit_hold = 1;
      wake = 0;
      step(0);
      expect_true(park_deferred && !t_valid && (wake_pending == limit_pending),
                  "park deferred and wake kept while the in-flight limit holds");
    end

    // the park begins in the first cycle in which the bundle is presented
    for (int i = 1; (i <= 3) && !redirected; i++) begin
      next_edge();
      hold = 0;
      limit_hold = 0;
      wake = (wake_at == 4) && (i == 1);
      exe_valid = (redirect_at == i);
      exe_redirect = exe_valid;
      if (exe_valid) exe = jump_to(base_pc + 200);
      step(0);
      if (i == 1) begin
        expect_true(!park_deferred, "park begins after the replay");
        expect_true(t_valid == (latch_before || wake_at >= 0),
                    "park released by the latched wake or a wake in its first cycle");
        expect_true(t_block.pkt == (base_pc + 80) >> 3, "successor block in T");
      end
      redirected = exe_valid;
    end
    next_edge();
    exe_valid = 0;
    exe_redirect = 0;
    wake = 0;
    hold = 0;
    step(0);
    expect_true(wake_pending == expect_latch,
                $sformatf("latch after a redirect over the park (latch %0d, wake %0d, redirect %0d)",
                          latch_before, wake_at, redirect_at));
  endtask

  task automatic directed_replay_wake();
    for (int latch_before = 0; latch_before < 2; latch_before++) begin
      for (int wake_at = -1; wake_at <= 4; wake_at++) begin
        for (int redirect_at = 0; redirect_at <= 3; redirect_at++) begin
          for (int limit_cycles = 0; limit_cycles <= 2; limit_cycles += 2) begin
            replay_wake_case(latch_before[0], wake_at, redirect_at, limit_cycles);
          end
        end
      end
    end
  endtask

  // an execute redirect for one cycle, then one idle cycle
  task automatic redirect_to(pc_t target);
    next_edge();
    idle_inputs();
    exe_valid = 1;
    exe_redirect = 1;
    exe = jump_to(target);
    step(0);
    next_edge();
    idle_inputs();
    step(0);
  endtask

  // A wait bundle at a loop end whose delivery takes a loop restart parks the FTG on the loop start.
  // A wake that released the bundle's park before or in the cycle of the restart has been taken,
  // so the loop start is offered from the cycle after the restart without another wake, and a
  // redirect that later drops the bundle gives that wake back. wake_at counts from the cycle of the
  // park correction (0 is latched before the park), -1 is no wake before the restart. The bundle is
  // fetched and parks the FTG from X, or replayed and released by the loop unit (early, before its
  // delivery, or in the cycle of its delivery). With drop_x a second fetched wait bundle, parked in
  // X after a second wake, is dropped by the restart and its wake goes back to the latch.
  task automatic restart_park_case(bit replayed, int wake_at, int restart_at, bit drop_x);
    pc_t base_pc;
    pc_t start_pc;
    bit  released;
    base_pc = {WINDOW_PKT + 28'd44, 3'd0};
    start_pc = base_pc + 16;
    released = 0;
    do_reset(2);
    next_edge();
    exe_valid = 1;
    exe_redirect = 1;
    exe = jump_to(base_pc);
    step(0);
    next_edge();
    exe_valid = 0;
    exe_redirect = 0;
    step(0);

    // cycle 0: a fetched wait bundle parks the FTG from X
    for (int now = 0; now < restart_at; now++) begin
      next_edge();
      idle_inputs();
      if (!replayed && (now == 0)) begin
        fix_valid = 1;
        fix = jump_to(base_pc + 40);
        fix.park = 1;
      end
      // A wake in cycle 0 is latched and taken in the first parked cycle. A replayed bundle is
      // released early by the loop unit, which records it then.
      if (wake_at == now) begin
        released = 1;
        if (replayed) begin
          loop_park = 1;
          loop_release = 1;
        end else begin
          wake = 1;
        end
      end
      // a second fetched wait bundle parks in X and is released too
      if (drop_x && (now == restart_at - 2)) begin
        fix_valid = 1;
        fix = jump_to(base_pc + 60);
        fix.park = 1;
      end
      if (drop_x && (now == restart_at - 1)) wake = 1;
      step(0);
    end

    // the delivery of the wait bundle takes a loop restart that parks on the loop start
    next_edge();
    idle_inputs();
    exe_valid = 1;
    exe = jump_to(start_pc);
    exe.park = 1;
    wait_dropped = drop_x && released;
    if (replayed) begin
      if (!released) begin
        loop_park = 1;
        loop_release = (wake_at == restart_at);
        released = loop_release;
      end
    end else begin
      wake = (wake_at == restart_at);
      if (wake_at == restart_at) released = 1;
    end
    step(0);
    next_edge();
    idle_inputs();
    step(0);
    expect_true(t_valid == released && parked == !released,
                $sformatf("%s wait bundle, wake %0d, restart %0d, drop %0d: loop start %s",
                          replayed ? "replayed" : "fetched", wake_at, restart_at, drop_x,
                          released ? "not offered without another wake" : "offered without a wake"));
    if (drop_x && released) begin
      expect_true(wake_pending, "wake of the dropped bundle in X not given back");
    end

    // a later wake releases a park still held
    if (!released) begin
      next_edge();
      wake = 1;
      step(0);
      expect_true(t_valid, "park on the loop start not released by its wake");
      next_edge();
      wake = 0;
      step(0);
    end

    // a redirect drops the bundle before it completes and gives its wake back
    next_edge();
    idle_inputs();
    wake_clear = 1;
    step(0);
    redirect_to(base_pc + 100);
    expect_true(wake_pending, $sformatf("%s wait bundle, wake %0d, restart %0d, drop %0d: redirect over the released bundle gave no wake back",
                                        replayed ? "replayed" : "fetched", wake_at, restart_at, drop_x));
  endtask

  task automatic directed_restart_park();
    for (int replayed = 0; replayed < 2; replayed++) begin
      for (int restart_at = 1; restart_at <= 5; restart_at++) begin
        for (int wake_at = -1; wake_at <= restart_at; wake_at++) begin
          if (replayed && wake_at == 0) continue;
          restart_park_case(replayed[0], wake_at, restart_at, 1'b0);
          if (!replayed && restart_at >= 4 && wake_at >= 0 && wake_at <= restart_at - 3) begin
            restart_park_case(1'b0, wake_at, restart_at, 1'b1);
          end
        end
      end
    end
  endtask

  // The FTG's park is released in the cycle in which the loop unit records a replayed park (mode 0)
  // or releases one it recorded before (mode 1). With older_replayed the loop unit recorded a
  // replayed park, not released, while the FTG was parked, so the FTG's own record is not the
  // youngest one. A redirect then drops every bundle, or only the replayed ones after the FTG's
  // bundle has completed, and must give a wake back exactly when a dropped bundle's park was
  // released.
  task automatic release_record_case(int mode, bit older_replayed, bit replayed_released,
                                     bit resolve_first);
    pc_t base_pc;
    bit  expect_latch;
    base_pc = {WINDOW_PKT + 28'd48, 3'd0};
    do_reset(2);
    redirect_to(base_pc);

    // the FTG parks on a fetched wait bundle
    next_edge();
    fix_valid = 1;
    fix = jump_to(base_pc + 24);
    fix.park = 1;
    step(0);
    next_edge();
    idle_inputs();
    step(0);
    if (older_replayed) begin
      next_edge();
      loop_park = 1;
      step(0);
      next_edge();
      idle_inputs();
      step(0);
    end
    expect_true(parked && !t_valid, "FTG parked");

    // one cycle: the FTG's release and a replayed park recorded or released
    next_edge();
    wake = 1;
    if (mode == 0) begin
      loop_park = 1;
      loop_release = replayed_released;
    end else begin
      loop_release = 1;
    end
    step(0);
    next_edge();
    idle_inputs();
    step(0);
    expect_true(!parked && t_valid, "FTG released");

    if (resolve_first) begin
      next_edge();
      wait_resolved = 1;
      step(0);
      next_edge();
      idle_inputs();
      step(0);
      expect_latch = (mode == 0) ? replayed_released : 1'b1;
    end else begin
      expect_latch = 1;
    end
    expect_true(!wake_pending, "no wake pending before the redirect");
    redirect_to(base_pc + 100);
    expect_true(wake_pending == expect_latch, $sformatf(
                "same-cycle release (mode %0d, older replayed %0d, released %0d, resolved first %0d): latch %0d after the redirect, expected %0d",
                mode, older_replayed, replayed_released, resolve_first, wake_pending,
                expect_latch));
  endtask

  task automatic directed_release_record();
    for (int mode = 0; mode < 2; mode++) begin
      for (int older = 0; older < 2; older++) begin
        for (int rel = 0; rel < 2; rel++) begin
          for (int resolve_first = 0; resolve_first < 2; resolve_first++) begin
            if (mode == 1 && (!older || rel)) continue;
            release_record_case(mode, older[0], rel[0], resolve_first[0]);
          end
        end
      end
    end
  endtask

  // one idle cycle
  task automatic idle_cycle();
    next_edge();
    idle_inputs();
    step(0);
  endtask

  // A wait bundle whose park is released: fetched and released by a wake in a parked cycle
  // (kind 0), fetched and released by a wake latched before the park (kind 1), or replayed and
  // released early by the loop unit (kind 2). The wait bundle is not resolved afterwards.
  task automatic released_wait(int kind, pc_t successor, string what);
    if (kind == 1) begin
      next_edge();
      idle_inputs();
      wake = 1;
      step(0);
    end
    next_edge();
    idle_inputs();
    if (kind == 2) begin
      loop_park = 1;
      loop_release = 1;
    end else begin
      fix_valid = 1;
      fix = jump_to(successor);
      fix.park = 1;
    end
    step(0);
    if (kind == 0) begin
      next_edge();
      idle_inputs();
      step(0);
      expect_true(parked && !t_valid, {what, ": not parked before its wake"});
      next_edge();
      idle_inputs();
      wake = 1;
      step(0);
      expect_true(t_valid, {what, ": not released by its wake"});
    end else if (kind == 1) begin
      next_edge();
      idle_inputs();
      step(0);
      expect_true(t_valid, {what, ": not released by the latched wake"});
    end
    idle_cycle();
    expect_true(!parked && !wake_pending, {what, ": park or latch left after the release"});
  endtask

  // Two wait bundles are released and still unresolved when one execute redirect drops both. The
  // latch has one bit, so it is set once, also when a wake was latched before the redirect
  // (latch_before) or the second park is released by a wake in the redirect cycle (late_release).
  // The two wait bundles then come again: the first one, fetched or replayed (again_replayed), is
  // released by the latch, and the second, fetched, parks until the next wake.
  task automatic wake_pair_case(int first_kind, int second_kind, bit latch_before,
                                bit late_release, bit again_replayed);
    pc_t   base_pc;
    string what;
    base_pc = {WINDOW_PKT + 28'd52, 3'd0};
    what = $sformatf("wait pair (kinds %0d %0d, latch before %0d, release in redirect %0d, again %s)",
                     first_kind, second_kind, latch_before, late_release,
                     again_replayed ? "replayed" : "fetched");
    do_reset(2);
    redirect_to(base_pc);

    // two released wait bundles, the second possibly released in the redirect cycle
    released_wait(first_kind, base_pc + 24, {what, ", first"});
    if (late_release) begin
      next_edge();
      idle_inputs();
      fix_valid = 1;
      fix = jump_to(base_pc + 56);
      fix.park = 1;
      step(0);
      idle_cycle();
      expect_true(parked && !t_valid, {what, ": second not parked before the redirect"});
    end else begin
      released_wait(second_kind, base_pc + 56, {what, ", second"});
    end
    if (latch_before) begin
      next_edge();
      idle_inputs();
      wake = 1;
      step(0);
      idle_cycle();
      expect_true(wake_pending, {what, ": wake not latched before the redirect"});
    end

    // one redirect drops both
    next_edge();
    idle_inputs();
    exe_valid = 1;
    exe_redirect = 1;
    exe = jump_to(base_pc + 8);
    wake = late_release;
    step(0);
    idle_cycle();
    expect_true(wake_pending && !parked, {what, ": latch not set by the redirect"});

    // the first comes again and takes the latch
    next_edge();
    idle_inputs();
    if (again_replayed) begin
      loop_park = 1;
      loop_release = 1;
      wake_clear = 1;
    end else begin
      fix_valid = 1;
      fix = jump_to(base_pc + 24);
      fix.park = 1;
    end
    step(0);
    if (!again_replayed) begin
      idle_cycle();
      expect_true(parked && t_valid, {what, ": first again not released by the latch"});
    end
    idle_cycle();
    expect_true(!parked && !wake_pending, {what, ": latch not taken by the first again"});

    // the second comes again and parks until the next wake
    next_edge();
    idle_inputs();
    fix_valid = 1;
    fix = jump_to(base_pc + 56);
    fix.park = 1;
    step(0);
    repeat (4) begin
      idle_cycle();
      expect_true(parked && !t_valid, {what, ": second again released without a wake"});
    end
    next_edge();
    idle_inputs();
    wake = 1;
    step(0);
    expect_true(t_valid, {what, ": second again not released by the next wake"});
    idle_cycle();
    expect_true(!parked && !wake_pending, {what, ": park or latch left after the second again"});
  endtask

  task automatic directed_wake_pair();
    for (int first_kind = 0; first_kind < 3; first_kind++) begin
      for (int second_kind = 0; second_kind < 3; second_kind++) begin
        for (int latch_before = 0; latch_before < 2; latch_before++) begin
          for (int again_replayed = 0; again_replayed < 2; again_replayed++) begin
            wake_pair_case(first_kind, second_kind, latch_before[0], 1'b0, again_replayed[0]);
          end
        end
      end
      wake_pair_case(first_kind, 0, 1'b0, 1'b1, 1'b0);
      wake_pair_case(first_kind, 0, 1'b0, 1'b1, 1'b1);
    end
  endtask

  task automatic next_edge();
    @(posedge clk);
    #1;
  endtask

  // In-flight queue, driven on its own beside the FTG and checked against a queue of its own.

  logic               if_deliver;
  bundle_t            if_bundle;
  loop_stack_t        if_lstack;
  logic               if_full;
  logic               if_exe_valid;
  logic               if_redirect;
  logic        [31:0] if_target;
  logic               if_taken;
  logic               if_train;
  logic               if_again;
  restart_t           if_restart;
  logic               if_train_valid;
  train_t             if_train_out;

  gsi_inflight u_inflight (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_deliver       (if_deliver),
      .i_deliver_bundle(if_bundle),
      .i_deliver_lstack(if_lstack),
      .o_full          (if_full),
      .i_exe_valid     (if_exe_valid),
      .i_exe_redirect  (if_redirect),
      .i_exe_target    (if_target),
      .i_exe_taken     (if_taken),
      .i_exe_train     (if_train),
      .i_exe_again     (if_again),
      .o_restart       (if_restart),
      .o_train_valid   (if_train_valid),
      .o_train         (if_train_out)
  );

  typedef struct {
    bundle_t     bundle;
    loop_stack_t lstack;
  } delivered_t;

  delivered_t q_model       [$];
  bit         q_train_valid;
  train_t     q_train;
  int n_if_full, n_if_again, n_if_complete, n_if_interrupt, n_if_empty_redirect;
  int n_if_train;

  function automatic bundle_t random_bundle();
    bundle_t b;
    header_t h;
    b = '0;
    h = $urandom;
    if ($urandom_range(99) < 60) h.ctrl = ctrl_kind_e'($urandom_range(1, 5));
    b.pc = window_pc();
    b.len = $urandom_range(2, 9);
    b.header = h;
    b.fault = ($urandom_range(99) < 5) ? fault_e'($urandom_range(1, 5)) : FAULT_NONE;
    b.pred_next = $urandom;
    b.static_mode = ($urandom_range(99) < 10);
    b.btb_hit = $urandom_range(1);
    b.btb_way = $urandom_range(1);
    b.ckpt = random_ckpt();
    return b;
  endfunction

  task automatic inflight_cycle(int fill_weight, int resolve_weight);
    int  size;
    bit  empty;
    bit  resolve;
    bit  apply;
    pc_t seq_next;

    // inputs as decode and execute would give them
    size = q_model.size();
    empty = (size == 0);
    if_exe_valid = !empty && ($urandom_range(99) < resolve_weight);
    if_redirect = ($urandom_range(99) < (if_exe_valid ? 15 : 2));
    if_again = if_exe_valid && if_redirect && ($urandom_range(99) < 30);
    if_target = $urandom;
    if_taken = $urandom_range(1);
    if_train = ($urandom_range(99) < 80);
    if_deliver = (size < INFLIGHT_DEPTH) && !if_redirect && ($urandom_range(99) < fill_weight);
    if_bundle = random_bundle();
    if_lstack = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    // the FTG sequence moves the reset one step after the falling edge
    #2;
    if (!rst_n) begin
      q_model.delete();
      q_train_valid = 0;
      return;
    end

    // outputs
    if (if_full !== (size == INFLIGHT_DEPTH) || if_train_valid !== q_train_valid ||
        (q_train_valid && if_train_out !== q_train)) begin
      errors++;
      if (errors < 20)
        $error(
            "cycle %0d: in-flight full/train %b%b, expected %b%b",
            cycle,
            if_full,
            if_train_valid,
            size == INFLIGHT_DEPTH,
            q_train_valid
        );
    end
    if (size == INFLIGHT_DEPTH) n_if_full++;
    if (if_redirect) begin
      restart_t exp;
      exp = '0;
      exp.target = if_target[31:1];
      exp.target_second = if_target[31:4] + 1;
      exp.target_third = if_target[31:4] + 2;
      exp.keep_live = !if_exe_valid && empty;
      if (!empty) begin
        delivered_t head;
        head = q_model[0];
        seq_next = head.bundle.pc + head.bundle.len;
        apply = if_exe_valid && !if_again && head.bundle.fault == FAULT_NONE &&
            !head.bundle.static_mode;
        exp.ckpt = head.bundle.ckpt;
        exp.apply = apply;
        exp.kind = head.bundle.header.ctrl;
        exp.taken = if_taken;
        exp.pc = head.bundle.pc;
        exp.seq_next = seq_next;
        exp.exit_pc = seq_next - 1;
        exp.lstack = head.lstack;
        if (if_again) n_if_again++;
        else if (if_exe_valid) n_if_complete++;
        else n_if_interrupt++;
      end else begin
        n_if_empty_redirect++;
      end
      // a restart with keep_live set carries nothing else that is used
      if (exp.keep_live ? (if_restart.keep_live !== 1'b1 || if_restart.target !== exp.target ||
                           if_restart.park !== 1'b0) : (if_restart !== exp)) begin
        errors++;
        if (errors < 20)
          $error("cycle %0d: in-flight restart %p, expected %p", cycle, if_restart, exp);
      end
    end

    // reference queue and training
    q_train_valid = 0;
    if (if_exe_valid) begin
      delivered_t head;
      head = q_model[0];
      seq_next = head.bundle.pc + head.bundle.len;
      if (if_train && head.bundle.fault == FAULT_NONE && !head.bundle.static_mode && (is_transfer(
              head.bundle.header.ctrl
          ) || head.bundle.btb_hit)) begin
        q_train_valid = 1;
        q_train.kind = head.bundle.header.ctrl;
        q_train.taken = if_taken;
        q_train.exit_pc = seq_next - 1;
        q_train.target = if_target[31:1];
        q_train.ghr = head.bundle.ckpt.ghr;
        q_train.btb_hit = head.bundle.btb_hit;
        q_train.btb_way = head.bundle.btb_way;
        q_train.two_packets = head.bundle.pc[30:3] != q_train.exit_pc[30:3];
        n_if_train++;
      end
    end
    if (if_redirect) begin
      q_model.delete();
    end else begin
      if (if_exe_valid) void'(q_model.pop_front());
      if (if_deliver) q_model.push_back('{bundle: if_bundle, lstack: if_lstack});
    end
  endtask

  // Predecode of a bundle in X, driven on its own beside the FTG. Only legal headers are used, so
  // the checks cover the predicted next address, the corrections and the loop levels after it.

  logic              pd_first;
  pc_t               pd_pc;
  bundle_len_t       pd_len;
  parcel_t     [8:0] pd_parcels;
  logic        [3:0] pd_last;
  logic              pd_known;
  logic        [3:0] pd_known_pos;
  logic              pd_exit_loop;
  ctrl_kind_e        pd_exit_kind;
  pc_t               pd_exit_target;
  loop_stack_t       pd_lpred;
  logic              pd_lbuf_en;
  logic              pd_static;
  fault_e            pd_fault;
  pc_t               pd_next;
  logic              pd_taken;
  logic              pd_btb_hit;
  logic              pd_fix_valid;
  restart_t          pd_fix;
  logic              pd_inval_valid;
  pkt_addr_t         pd_inval_pkt;
  logic              pd_relocate;
  logic              pd_kill_cut;
  logic              pd_stop;
  logic              pd_drop;
  logic              pd_wait_parked;

  gsi_predecode u_predecode (
      .i_first          (pd_first),
      .i_pc             (pd_pc),
      .i_len            (pd_len),
      .i_seq_next       (pd_pc + pc_t'(pd_len)),
      .i_parcels        (pd_parcels),
      .i_fetch_fault    (FAULT_NONE),
      .i_static_mode    (pd_static),
      .i_ckpt           ('0),
      .i_last           (pd_last),
      .i_contig         (1'b1),
      .i_head_fault     (1'b0),
      .i_known          (pd_known),
      .i_known_pos      (pd_known_pos),
      .i_late           (1'b0),
      .i_late_high      (1'b0),
      .i_exit_valid     (pd_known),
      .i_exit_second    (pd_known_pos[3]),
      .i_exit_parcel    (pd_known_pos[2:0]),
      .i_exit_kind      (pd_exit_kind),
      .i_exit_loop      (pd_exit_loop),
      .i_exit_target    (pd_exit_target),
      .i_exit_pkt       (pd_pc[30:3]),
      .i_lpred          (pd_lpred),
      .i_lbuf_en        (pd_lbuf_en),
      .i_ecc_retry      (1'b0),
      .i_ecc_fault      (1'b0),
      .o_fault          (pd_fault),
      .o_next           (pd_next),
      .o_taken          (pd_taken),
      .o_btb_hit        (pd_btb_hit),
      .o_fix_valid      (pd_fix_valid),
      .o_fix            (pd_fix),
      .o_btb_inval_valid(pd_inval_valid),
      .o_btb_inval_pkt  (pd_inval_pkt),
      .o_relocate       (pd_relocate),
      .o_kill_cut       (pd_kill_cut),
      .o_stop           (pd_stop),
      .o_drop           (pd_drop),
      .o_refetch        (),
      .o_wait_parked    (pd_wait_parked)
  );

  int n_pd_loop_back, n_pd_loop_match, n_pd_loop_wrong, n_pd_setup_fix, n_pd_pop_fix, n_pd_hinted;

  task automatic predecode_case();
    header_t            h;
    int                 len;
    int                 slots;
    bit          [31:0] last;
    pc_t                seq;
    pc_t                direct;
    bit                 back;
    pc_t                target;
    loop_stack_t        after;
    int                 pops;
    bit                 hinted;
    bit                 is_wait;
    bit                 in_block;
    bit                 exit_match;
    bit                 loop_back;
    bit                 loop_wrong;
    bit                 setup_fix;
    bit                 pop_fix;
    bit                 fix;
    pc_t                next;
    bit                 taken;
    loop_stack_t        exp_lpred;
    int                 k;

    // a legal header: full slots only, control in the last slot
    h = '0;
    slots = $urandom_range(1, 4);
    h.slots_m1 = slots - 1;
    k = $urandom_range(99);
    if (k < 35) h.ctrl = CTRL_NONE;
    else if (k < 60) h.ctrl = CTRL_LOOP;
    else h.ctrl = ctrl_kind_e'($urandom_range(1, 5));
    if (is_direct(h.ctrl)) h.hint = $urandom_range(1);
    if (is_transfer(h.ctrl)) h.loop_pop = $urandom_range(0, 3);
    if (h.ctrl == CTRL_NONE && $urandom_range(99) < 10) h.wait_kind = WAIT_SLEEP;
    h.decode = $urandom;
    len = 1 + 2 * slots;
    for (int i = 0; i < 9; i++) pd_parcels[i] = $urandom;
    pd_parcels[0] = h;
    last = $urandom;
    if (h.ctrl == CTRL_LOOP) begin
      last = '0;
      last[15:0] = $urandom_range(0, 4);
      last[25:16] = $urandom_range(0, 40);
      last[26] = $urandom_range(1);
    end else if (is_direct(h.ctrl)) begin
      last[23:0] = 24'($signed($urandom_range(0, 400)) - 200);
    end
    {pd_parcels[len-1], pd_parcels[len-2]} = last;

    pd_first = 1;
    pd_len = len;
    pd_last = 4'($urandom_range(0, 8 - len + 1) + len - 1);
    pd_pc = {WINDOW_PKT, 3'd0} + $urandom_range(0, 400);
    pd_static = $urandom_range(1);
    pd_lbuf_en = $urandom_range(1);
    seq = pd_pc + len;

    // levels, often ending where this bundle ends
    pd_lpred = random_lpred();
    if (pd_lpred[0].valid && $urandom_range(99) < 60) begin
      k = pd_lpred[1].valid && ($urandom_range(1) == 0) ? 1 : 0;
      pd_pc = pd_lpred[k].loop_end - len;
      seq = pd_pc + len;
    end
    direct = pd_pc + pc_t'({{7{last[23]}}, last[23:0]});
    model_loop_end(pd_lpred, seq, back, target, after, pops);

    // the block's prediction: none, at this bundle's last parcel, or past it
    k = $urandom_range(99);
    pd_known = (k < 60);
    pd_known_pos = (k < 45) ? pd_last : 4'(pd_last + $urandom_range(0, 1));
    pd_exit_loop = $urandom_range(1);
    pd_exit_kind = ($urandom_range(99) < 80) ? h.ctrl : ctrl_kind_e'($urandom_range(1, 5));
    pd_exit_target = ($urandom_range(99) < 70 && back) ? target : window_pc();
    #1;

    // expected, from the spec
    hinted = pd_static ?
        (h.hint && is_direct(h.ctrl)) : (h.ctrl == CTRL_JUMP || h.ctrl == CTRL_CALL);
    is_wait = (h.wait_kind != WAIT_NONE);
    in_block = pd_known && (pd_known_pos <= pd_last);
    exit_match = in_block && (pd_known_pos == pd_last) && (pd_exit_loop || pd_exit_kind == h.ctrl);
    loop_back = back && (h.ctrl == CTRL_NONE);
    loop_wrong = (loop_back && !(exit_match && pd_exit_loop && pd_exit_target == target)) ||
        (exit_match && pd_exit_loop && !loop_back);
    setup_fix = (h.ctrl == CTRL_LOOP) && (last[15:0] > 1) && (last[25:16] != 0) &&
        !(last[26] && pd_lbuf_en);
    pop_fix = exit_match && !pd_exit_loop && (h.loop_pop != 0) && pd_lpred[0].valid;
    fix = (in_block && !exit_match) || (!exit_match && hinted) || is_wait || loop_wrong || setup_fix || pop_fix;
    next = seq;
    taken = 0;
    if (loop_back) begin
      next  = target;
      taken = 1;
    end else if (exit_match && !pd_exit_loop) begin
      next  = pd_exit_target;
      taken = 1;
    end else if (hinted) begin
      next  = direct;
      taken = 1;
    end
    exp_lpred = pd_lpred;
    if (h.ctrl == CTRL_LOOP) begin
      if (last[15:0] != 0 && last[25:16] != 0) begin
        loop_level_t lv;
        lv.valid = 1;
        lv.buffered = last[26] && pd_lbuf_en;
        lv.start = seq;
        lv.loop_end = seq + last[25:16];
        lv.count = last[15:0];
        exp_lpred = {pd_lpred[1:0], lv};
      end
    end else if (is_transfer(h.ctrl) && taken) begin
      exp_lpred = '0;
      for (int i = 0; i + h.loop_pop < LOOP_LEVELS; i++) exp_lpred[i] = pd_lpred[i+h.loop_pop];
    end else begin
      exp_lpred = after;
    end

    if (pd_fault != FAULT_NONE || pd_next !== next || pd_taken !== taken || pd_fix_valid !== fix ||
        pd_relocate !== (exit_match && !fix) || (fix && (pd_fix.target !== next ||
        pd_fix.target_second !== next[30:3] + 28'd1 || pd_fix.target_third !== next[30:3] + 28'd2 ||
        pd_fix.ckpt.lpred !== exp_lpred || pd_fix.exit_pc !== seq - 1 || pd_fix.seq_next !== seq ||
        pd_fix.kind !== h.ctrl || pd_fix.taken !== taken || pd_fix.apply !== !pd_static))) begin
      errors++;
      if (errors < 20)
        $error(
            "predecode: pc %h hdr %h next %h/%h taken %b/%b fix %b/%b lpred %h/%h",
            pd_pc,
            h,
            pd_next,
            next,
            pd_taken,
            taken,
            pd_fix_valid,
            fix,
            pd_fix.ckpt.lpred,
            exp_lpred
        );
    end
    if (loop_back) n_pd_loop_back++;
    if (loop_back && !loop_wrong) n_pd_loop_match++;
    if (loop_wrong) n_pd_loop_wrong++;
    if (setup_fix) n_pd_setup_fix++;
    if (pop_fix) n_pd_pop_fix++;
    if (hinted && !exit_match) n_pd_hinted++;
  endtask

  bit predecode_done;

  initial begin
    pd_first = 0;
    predecode_done = 0;
    #3;
    repeat (20000) begin
      predecode_case();
      #1;
    end
    predecode_done = 1;
  end

  bit inflight_done;

  initial begin
    if_deliver = 0;
    if_bundle = '0;
    if_lstack = '0;
    if_exe_valid = 0;
    if_redirect = 0;
    if_target = '0;
    if_taken = 0;
    if_train = 0;
    if_again = 0;
    q_train_valid = 0;
    inflight_done = 0;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      @(negedge clk);
      // phases that fill the queue to full and that drain it
      inflight_cycle((i / 2000) % 2 ? 40 : 90, (i / 2000) % 2 ? 70 : 20);
    end
    @(negedge clk);
    if_deliver = 0;
    if_exe_valid = 0;
    if_redirect = 0;
    inflight_done = 1;
  end

  // test sequence

  initial begin
    errors = 0;
    static_all = 0;
    region_cfg = '0;
    w_exe = 3;
    w_fix = 3;
    w_train = 30;
    w_inval = 3;
    w_wake = 4;
    w_ready = 75;
    w_park = 20;
    w_far = 5;
    w_hold = 1;
    w_loops = 50;
    lbuf_en = 1;
    rst_n = 0;
    idle_inputs();
    model_reset();

    // directed wake cases alone
    if ($value$plusargs("test=%s", test_name) && (test_name != "random")) begin
      case (test_name)
        "replay_wake": directed_replay_wake();
        "restart_park": directed_restart_park();
        "release_record": directed_release_record();
        "wake_pair": directed_wake_pair();
        default: expect_true(0, {"unknown test ", test_name});
      endcase
      if (errors == 0) $display("PASSED");
      else $display("FAILED with %0d errors", errors);
      $finish;
    end

    directed();
    directed_loops();
    directed_restore();
    directed_static_boundary();
    directed_replay_wake();
    directed_restart_park();
    directed_release_record();
    directed_wake_pair();

    // random traffic in phases with different weights, a reset in mid-traffic between phases
    do_reset(2);
    random_regions();
    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0: begin
          w_train = 40;
          w_exe   = 2;
          w_ready = 90;
        end
        1: begin
          w_train = 20;
          w_exe   = 6;
          w_fix   = 6;
          w_ready = 50;
        end
        2: begin
          w_train = 60;
          w_exe   = 1;
          w_fix   = 1;
          w_ready = 100;
          w_far   = 0;
        end
        default: begin
          w_train = 30;
          w_exe   = 3;
          w_fix   = 3;
          w_ready = 70;
          w_wake  = 1;
        end
      endcase
      repeat (RANDOM_CYCLES / 4) step(1);
      step(0);
      do_reset($urandom_range(1, 3));
    end

    $display(
        "accepted %0d, predicted taken %0d (second packet %0d, branch %0d, call %0d, return %0d)",
        n_accept, n_kill, n_kill_second, n_branch_taken, n_call, n_return);
    $display("restarts: execute %0d, front end %0d, keep live %0d, apply %0d, park %0d", n_exe,
             n_fix, n_keep_live, n_apply, n_park);
    $display(
        "wake release now %0d, pending %0d, given back %0d; static hidden %0d; trains %0d, invalidates %0d",
        n_release_now, n_release_pending, n_given_back, n_static_skip, n_train, n_inval);
    $display("region hits %0d, blocks across the TCM edge %0d, resets %0d", n_attr_hit, n_attr_tcm,
             n_resets);
    $display("loops: back %0d (after pops %0d), pops without exit %0d, after a BTB exit %0d",
             n_loop_back, n_loop_shared, n_loop_pops, n_loop_after_btb);
    $display(
        "X order: setups %0d, transfer pops %0d, loop-backs %0d, end pops %0d; hold %0d, oldest %0d",
        n_x_setup, n_x_pop, n_x_back, n_x_end_pop, n_hold, n_oldest);
    $display(
        "replay parks %0d (released later %0d), parks dropped by a loop restart %0d, deferred parks %0d (latched %0d)",
        n_loop_park, n_loop_release, n_wait_dropped, n_defer_begin, n_defer_latched);
    $display("loop restarts that park %0d, on a released wait bundle %0d", n_restart_park,
             n_restart_taken);
    wait (predecode_done);
    $display(
        "predecode: loop-backs %0d (as predicted %0d), loop corrections %0d, setups %0d, pops %0d, hinted %0d",
        n_pd_loop_back, n_pd_loop_match, n_pd_loop_wrong, n_pd_setup_fix, n_pd_pop_fix,
        n_pd_hinted);
    expect_true(
        n_pd_loop_back > 500 && n_pd_loop_match > 100 && n_pd_loop_wrong > 100 &&
                n_pd_setup_fix > 500 && n_pd_pop_fix > 100,
        "too few predecode loop cases");
    wait (inflight_done);
    $display("in-flight: full %0d, again %0d, completed %0d, interrupt %0d, empty %0d, trains %0d",
             n_if_full, n_if_again, n_if_complete, n_if_interrupt, n_if_empty_redirect, n_if_train);

    // the run must have reached each behaviour
    expect_true(n_kill_second > 50 && n_branch_taken > 50 && n_call > 20 && n_return > 20,
                "too few predictions of each kind");
    expect_true(n_release_now > 5 && n_release_pending > 5 && n_keep_live > 20,
                "too few wakes or keep-live restarts");
    expect_true(n_given_back > 5, "too few latched wakes given back by a redirect");
    expect_true(n_loop_park > 20 && n_wait_dropped > 5, "too few replay parks or dropped parks");
    expect_true(n_defer_begin > 20 && n_defer_latched > 5, "too few deferred parks");
    expect_true(n_restart_park > 20 && n_restart_taken > 5, "too few loop restarts that park");
    expect_true(n_static_skip > 10 && n_attr_hit > 100 && n_attr_tcm > 5,
                "too few static or region cases");
    expect_true(
        n_loop_back > 100 && n_loop_shared > 10 && n_loop_pops > 50 && n_loop_after_btb > 10,
        "too few loop predictions");
    expect_true(
        n_x_setup > 100 && n_x_pop > 100 && n_x_back > 100 && n_x_end_pop > 100 &&
                n_hold > 100 && n_oldest > 20,
        "too few loop, hold or restore cases");
    expect_true(
        n_if_full > 100 && n_if_again > 50 && n_if_complete > 100 &&
                n_if_interrupt > 20 && n_if_empty_redirect > 5 && n_if_train > 1000,
        "too few in-flight cases");

    if (errors == 0) $display("PASSED");
    else $display("FAILED with %0d errors", errors);
    $finish;
  end

endmodule
