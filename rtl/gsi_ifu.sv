// Greipstad-IFU top level.
// The FTG predicts 32-byte blocks into the fetch side, which reads them from the TCM, cuts bundles
// and hands them to the decompressor, whose output register drives the bundle port. The in-flight
// queue tracks delivered bundles until execute resolves them and restores the predictors on a
// redirect.
module gsi_ifu
  import gsi_pkg::*;
#(
  parameter bit          KEYSTREAM_EN   = 1'b1,
  parameter bit          DECOMP_EN      = 1'b1,
  parameter bit          XIP_EN         = 1'b1,
  parameter int unsigned TCM_BANK_BYTES = 65536,
  parameter logic [31:0] TCM_BASE       = 32'h0000_0000
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // bundle port to decode
  output logic                    o_bundle_valid,
  input  logic                    i_bundle_ready,
  output logic [31:0]             o_bundle_addr,
  output logic [3:0]              o_bundle_len,
  output logic [15:0]             o_bundle_header,
  output logic [3:0][31:0]        o_bundle_slot,
  output logic [3:0]              o_bundle_slot_valid,
  output logic [31:0]             o_bundle_pred_next,
  output logic [2:0]              o_bundle_fault,

  // execute port
  input  logic                    i_exe_valid,
  input  logic                    i_exe_redirect,
  input  logic [31:0]             i_exe_target,
  input  logic                    i_exe_taken,
  input  logic                    i_exe_train,
  input  logic                    i_exe_again,
  input  logic                    i_exe_loop_save,
  input  logic                    i_exe_loop_restore,
  input  loop_stack_t             i_exe_loop_stack,
  output loop_stack_t             o_loop_stack,
  input  logic                    i_wake,

  // loader AXI4 slave
  input  logic [AXI_SLV_ID_W-1:0] i_s_awid,
  input  logic [31:0]             i_s_awaddr,
  input  logic [7:0]              i_s_awlen,
  input  logic [2:0]              i_s_awsize,
  input  logic [1:0]              i_s_awburst,
  input  logic                    i_s_awvalid,
  output logic                    o_s_awready,
  input  logic [63:0]             i_s_wdata,
  input  logic [7:0]              i_s_wstrb,
  input  logic                    i_s_wlast,
  input  logic                    i_s_wvalid,
  output logic                    o_s_wready,
  output logic [AXI_SLV_ID_W-1:0] o_s_bid,
  output logic [1:0]              o_s_bresp,
  output logic                    o_s_bvalid,
  input  logic                    i_s_bready,
  input  logic [AXI_SLV_ID_W-1:0] i_s_arid,
  input  logic [31:0]             i_s_araddr,
  input  logic [7:0]              i_s_arlen,
  input  logic [2:0]              i_s_arsize,
  input  logic [1:0]              i_s_arburst,
  input  logic                    i_s_arvalid,
  output logic                    o_s_arready,
  output logic [AXI_SLV_ID_W-1:0] o_s_rid,
  output logic [63:0]             o_s_rdata,
  output logic [1:0]              o_s_rresp,
  output logic                    o_s_rlast,
  output logic                    o_s_rvalid,
  input  logic                    i_s_rready,

  // external fetch AXI4 read master
  output logic [AXI_MST_ID_W-1:0] o_m_arid,
  output logic [31:0]             o_m_araddr,
  output logic [7:0]              o_m_arlen,
  output logic [2:0]              o_m_arsize,
  output logic [1:0]              o_m_arburst,
  output logic [3:0]              o_m_arcache,
  output logic [2:0]              o_m_arprot,
  output logic                    o_m_arvalid,
  input  logic                    i_m_arready,
  input  logic [AXI_MST_ID_W-1:0] i_m_rid,
  input  logic [63:0]             i_m_rdata,
  input  logic [1:0]              i_m_rresp,
  input  logic                    i_m_rlast,
  input  logic                    i_m_rvalid,
  output logic                    o_m_rready,

  // APB4 register slave
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [APB_ADDR_W-1:0]   i_paddr,
  input  logic [31:0]             i_pwdata,
  input  logic [3:0]              i_pstrb,
  input  logic [2:0]              i_pprot,
  output logic [31:0]             o_prdata,
  output logic                    o_pready,
  output logic                    o_pslverr,

  // Q-Channel for the AXI master
  input  logic                    i_qreq_n,
  output logic                    o_qaccept_n,
  output logic                    o_qdeny,
  output logic                    o_qactive
);

  // configuration
  region_cfg_t [REGIONS-1:0] region_cfg;
  logic                      static_all;
  logic                      dict_we;
  logic [DICT_IDX_W-1:0]     dict_addr;
  logic [31:0]               dict_wdata;
  logic [31:0]               dict_rdata;
  logic                      cfg_write_ok;

  // FTG to fetch side
  logic                      t_valid;
  logic                      t_loaded;
  block_t                    t_block;
  logic                      t_kill;
  logic                      t_ready;
  logic                      pred_valid;
  block_pred_t               pred;
  logic                      held;
  logic                      replay_parked;
  logic                      loop_wake_taken;
  logic                      loop_park;
  logic                      loop_release;
  logic                      loop_park_defer;
  logic                      parked;
  logic                      park_deferred;
  logic                      park_begun;
  logic                      wait_resolved;

  // restarts and training
  logic                      exe_restart_valid;
  restart_t                  exe_restart;
  restart_t                  inflight_restart;
  logic                      fix_restart_valid;
  restart_t                  fix_restart;
  logic                      train_valid;
  train_t                    train;
  logic                      btb_inval_valid;
  pkt_addr_t                 btb_inval_pkt;
  logic                      btb_inval_way;

  // TCM fetch
  logic                      tcm_en;
  pkt_addr_t                 tcm_pkt;
  logic                      tcm_two;
  packet_t [1:0]             tcm_data;

  // raw bundle to the decompressor
  logic                      raw_valid;
  raw_bundle_t               raw;
  pc_t                       raw_seq_next;
  logic                      raw_ready;

  // delivery
  logic                      out_valid;
  bundle_t                   out_bundle;
  logic                      inflight_full;
  logic                      deliver;
  logic                      flush;
  logic                      loop_restart_valid;
  logic                      cut_hold;
  logic                      decomp_hold;

  // xip: fetch side to the external path, Q-Channel
  logic                      replay_hold;
  logic [1:0]                xip_lookup;
  pkt_addr_t                 xip_pkt;
  pkt_addr_t                 xip_next;
  pkt_attr_t [1:0]           xip_attr;
  parcel_idx_t [1:0]         xip_entry;
  logic [1:0]                xip_drop;
  logic                      xip_restart;
  logic                      xip_ok;
  logic [1:0]                xip_defer;
  logic [1:0]                defer_done;
  xid_t [1:0]                defer_id;
  packet_t [1:0]             xip_data;
  logic [1:0][1:0]           xip_beat_valid;
  fault_e [1:0][1:0]         xip_beat_fault;
  xid_t [1:0]                xip_id;
  beat_t [XREADS-1:0][LINE_BEATS-1:0]  fwd_data;
  logic [XREADS-1:0][LINE_BEATS-1:0]   fwd_valid;
  fault_e [XREADS-1:0][LINE_BEATS-1:0] fwd_fault;
  logic                      xip_run;
  logic                      xip_outstanding;
  logic                      demand_waiting;
  logic                      qstopped;
  // xip end

  assign flush = i_exe_redirect || loop_restart_valid;

  // registers
  logic                      prefetch_en;
  logic                      lbuf_en;
  logic                      cfg_write;
  logic [IC_WAYS-1:0]        cache_lock;
  logic                      cache_inv_valid;
  cache_inv_t                cache_inv;
  logic                      inv_busy;
  logic                      key_write_valid;
  key_write_t                key_write;
  logic [KEY_SLOTS-1:0]      zeroize;
  logic [KEY_SLOTS-1:0]      key_size;
  logic [KEY_SLOTS-1:0]      key_started;
  logic [KEY_SLOTS-1:0]      key_loaded;
  logic [KEY_SLOTS-1:0]      key_zeroized;
  logic                      delivery_held;
  logic                      delivery_parked;

  // A wait bundle parks either the FTG or, in replay, the replay sequencer. The FTG can park on a
  // wait bundle behind a loop that still replays, and delivery goes on until the replay ends.
  // Such a park is deferred until the wait bundle is presented, and delivery is not held before.
  assign park_begun      = parked && !park_deferred;
  assign delivery_held   = (held && !park_deferred && !replay_hold) || replay_parked;
  assign delivery_parked = (park_begun && !replay_hold) || replay_parked;

  gsi_regs #(
    .KEYSTREAM_EN  (KEYSTREAM_EN),
    .DECOMP_EN     (DECOMP_EN),
    .XIP_EN        (XIP_EN),
    .TCM_BANK_BYTES(TCM_BANK_BYTES),
    .TCM_BASE      (TCM_BASE)
  ) u_regs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_psel           (i_psel),
    .i_penable        (i_penable),
    .i_pwrite         (i_pwrite),
    .i_paddr          (i_paddr),
    .i_pwdata         (i_pwdata),
    .i_pstrb          (i_pstrb),
    .i_pprot          (i_pprot),
    .o_prdata         (o_prdata),
    .o_pready         (o_pready),
    .o_pslverr        (o_pslverr),
    .o_region_cfg     (region_cfg),
    .o_static_all     (static_all),
    .o_prefetch_en    (prefetch_en),
    .o_lbuf_en        (lbuf_en),
    .o_cfg_write      (cfg_write),
    .o_dict_we        (dict_we),
    .o_dict_addr      (dict_addr),
    .o_dict_wdata     (dict_wdata),
    .i_dict_rdata     (dict_rdata),
    .o_cache_lock     (cache_lock),
    .o_cache_inv_valid(cache_inv_valid),
    .o_cache_inv      (cache_inv),
    .i_inv_busy       (inv_busy),
    .o_key_write_valid(key_write_valid),
    .o_key_write      (key_write),
    .o_zeroize        (zeroize),
    .o_key_size       (key_size),
    .i_key_started    (key_started),
    .i_key_loaded     (key_loaded),
    .i_key_zeroized   (key_zeroized),
    .i_cfg_write_ok   (cfg_write_ok),
    .i_held           (delivery_held),
    .i_parked         (delivery_parked),
    .i_qstopped       (qstopped),
    .i_fault_valid    (deliver && (out_bundle.fault != FAULT_NONE)),
    .i_fault_pc       (out_bundle.pc),
    .i_fault_code     (out_bundle.fault)
  );

  // fetch target generator
  // A redirect with nothing unresolved restores the oldest bundle not yet delivered: D, else X,
  // else the oldest block in the fetch buffer or the FTQ.
  logic                      oldest_valid;
  pred_ckpt_t                oldest_ckpt;
  logic                      front_valid;
  pred_ckpt_t                front_ckpt;
  logic                      x_held;
  logic                      x_corrected;
  logic                      x_wait_parked;
  loop_stack_t               x_lpred;
  logic                      wake_pending;
  logic                      wake_clear;
  logic                      prefetch_parked;

  // The latched wake releases the FTG's park in its first parked cycle without a wake on the
  // port, so the prefetch stop takes that cycle as the last one parked.
  assign prefetch_parked = parked && !(wake_pending && !park_deferred);

  // X counts even in the redirect cycle, when raw_valid is already low.
  assign oldest_valid = out_valid || x_held || front_valid;
  assign oldest_ckpt  = out_valid ? out_bundle.ckpt : x_held ? raw.ckpt : front_ckpt;

  // fetch target generator
  gsi_ftg #(
    .XIP_EN        (XIP_EN),
    .TCM_BANK_BYTES(TCM_BANK_BYTES),
    .TCM_BASE      (TCM_BASE)
  ) u_ftg (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_region_cfg       (region_cfg),
    .i_static_all       (static_all),
    .i_exe_restart_valid(exe_restart_valid),
    .i_exe_restart      (exe_restart),
    .i_exe_redirect     (i_exe_redirect),
    .i_resolve_valid    (i_exe_valid),
    .i_resolve          (inflight_restart),
    .i_fix_restart_valid(fix_restart_valid),
    .i_fix_restart      (fix_restart),
    .i_train_valid      (train_valid),
    .i_train            (train),
    .i_btb_inval_valid  (btb_inval_valid),
    .i_btb_inval_pkt    (btb_inval_pkt),
    .i_btb_inval_way    (btb_inval_way),
    .i_oldest_valid     (oldest_valid),
    .i_oldest_ckpt      (oldest_ckpt),
    .i_hold             (replay_hold),
    .i_x_move           (raw_valid && raw_ready),
    .i_x_bundle         (raw),
    .i_x_seq_next       (raw_seq_next),
    .o_x_lpred          (x_lpred),
    .i_wake             (i_wake && !loop_wake_taken),
    .i_wake_clear       (wake_clear),
    .o_wake_pending     (wake_pending),
    .i_wait_resolved    (wait_resolved),
    .i_wait_dropped     (x_held && x_wait_parked),
    .i_loop_park        (loop_park),
    .i_loop_release     (loop_release),
    .i_park_defer       (loop_park_defer),
    .i_limit_hold       (inflight_full),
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

  // fetch queue, fetch buffer and aligner
  // ECC ports of the fetch side not yet wired
  struct packed {
    logic                   wb_valid;
    gsi_ecc_pkg::ecc_loc_t   wb_loc;
    gsi_ecc_pkg::ecc_row_t   wb_row;
    logic                   inv_valid;
    logic                   inv_way;
    logic [6:0]             inv_set;
    logic                   probe_hit;
    gsi_ecc_pkg::ecc_event_t event_out;
  } fetch_ecc_unused;
  logic unused_fetch_ecc;
  assign unused_fetch_ecc = ^fetch_ecc_unused;
  gsi_ecc_pkg::ecc_row_check_t [1:0] fetch_tcm_check;
  gsi_ecc_pkg::ecc_row_check_t [1:0] fetch_l_check;
  logic                              fetch_tcm_init_busy;
  logic                              fetch_tcm_write_valid;
  gsi_ecc_pkg::ecc_loc_t             fetch_tcm_write_loc;


  gsi_fetch #(
    .DECOMP_EN     (DECOMP_EN),
    .XIP_EN        (XIP_EN),
    .TCM_BANK_BYTES(TCM_BANK_BYTES),
    .TCM_BASE      (TCM_BASE)
  ) u_fetch (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_flush          (flush),
    .i_hold           (replay_hold),
    .i_cut_hold       (cut_hold),
    .i_t_valid        (t_valid),
    .i_t_loaded       (t_loaded),
    .i_t_block        (t_block),
    .i_t_kill         (t_kill),
    .o_t_ready        (t_ready),
    .i_pred_valid     (pred_valid),
    .i_pred           (pred),
    .o_fix_valid      (fix_restart_valid),
    .o_fix            (fix_restart),
    .o_btb_inval_valid(btb_inval_valid),
    .o_btb_inval_pkt  (btb_inval_pkt),
    .o_btb_inval_way  (btb_inval_way),
    .o_tcm_en         (tcm_en),
    .o_tcm_pkt        (tcm_pkt),
    .o_tcm_two        (tcm_two),
    .i_tcm_data       (tcm_data),
    .o_xip_lookup     (xip_lookup),
    .o_xip_pkt        (xip_pkt),
    .o_xip_next       (xip_next),
    .o_xip_attr       (xip_attr),
    .o_xip_entry      (xip_entry),
    .o_xip_drop       (xip_drop),
    .o_xip_restart    (xip_restart),
    .i_xip_ok         (xip_ok),
    .i_xip_data       (xip_data),
    .i_xip_beat_valid (xip_beat_valid),
    .i_xip_beat_fault (xip_beat_fault),
    .i_xip_id         (xip_id),
    .i_xip_defer      (xip_defer),
    .i_defer_done     (defer_done),
    .i_defer_id       (defer_id),
    .i_fwd_data       (fwd_data),
    .i_fwd_valid      (fwd_valid),
    .i_fwd_fault      (fwd_fault),
    .o_raw_valid      (raw_valid),
    .o_raw            (raw),
    .o_raw_seq_next   (raw_seq_next),
    .i_raw_ready      (raw_ready),
    .i_lpred          (x_lpred),
    .i_lbuf_en        (lbuf_en),
    .o_front_valid    (front_valid),
    .o_front_ckpt     (front_ckpt),
    .o_x_held         (x_held),
    .o_x_corrected    (x_corrected),
    .o_x_wait_parked  (x_wait_parked),
    .i_ecc_check        (1'b1),
    .i_tcm_check        (fetch_tcm_check),
    .i_tcm_init_busy    (fetch_tcm_init_busy),
    .i_l_check          (fetch_l_check),
    .i_l_macro          (2'b00),
    .i_l_way            (2'b00),
    .i_tcm_write_valid  (fetch_tcm_write_valid),
    .i_tcm_write_loc    (fetch_tcm_write_loc),
    .i_cache_write_en   ('0),
    .i_cache_write_set  ('0),
    .i_cache_clear_valid('0),
    .i_cache_clear_way  ('0),
    .i_cache_clear_set  ('0),
    .i_cache_clear_all  (1'b0),
    .o_cbuf_wb_valid    (fetch_ecc_unused.wb_valid),
    .o_cbuf_wb_loc      (fetch_ecc_unused.wb_loc),
    .o_cbuf_wb_row      (fetch_ecc_unused.wb_row),
    .i_cbuf_wb_grant    (1'b0),
    .o_fetch_inv_valid  (fetch_ecc_unused.inv_valid),
    .o_fetch_inv_way    (fetch_ecc_unused.inv_way),
    .o_fetch_inv_set    (fetch_ecc_unused.inv_set),
    .i_probe_loc        ('0),
    .o_probe_hit        (fetch_ecc_unused.probe_hit),
    .o_event            (fetch_ecc_unused.event_out)
  );

  // clean cache check bits until the cache supplies its own
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      fetch_l_check[lane] = gsi_ecc_pkg::ecc_encode_row(xip_data[lane]);
    end
  end

  // tightly coupled memory and loader port
  // TCM ECC ports, tied until the registers, correction buffer and scrubber drive them
  gsi_ecc_pkg::ecc_row_check_t [1:0] tcm_check;
  gsi_ecc_pkg::ecc_event_t           tcm_event_write;
  gsi_ecc_pkg::ecc_event_t           tcm_event_read;
  gsi_ecc_pkg::ecc_row_t             tcm_scrub_rdata;
  gsi_ecc_pkg::ecc_loc_t             tcm_write_loc;
  logic                              tcm_init_busy;
  logic                              tcm_inject_taken;
  logic                              tcm_cbuf_grant;
  logic                              tcm_scrub_grant;
  logic                              tcm_write_valid;
  logic                              unused_tcm_ecc;

  assign unused_tcm_ecc = ^{tcm_check, tcm_event_write, tcm_event_read, tcm_scrub_rdata,
      tcm_write_loc, tcm_init_busy, tcm_inject_taken, tcm_cbuf_grant, tcm_scrub_grant,
      tcm_write_valid};

  gsi_tcm #(
    .TCM_BANK_BYTES(TCM_BANK_BYTES),
    .TCM_BASE      (TCM_BASE)
  ) u_tcm (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_fetch_en  (tcm_en),
    .i_fetch_pkt (tcm_pkt),
    .i_fetch_two (tcm_two),
    .o_fetch_data(tcm_data),
    .i_awid      (i_s_awid),
    .i_awaddr    (i_s_awaddr),
    .i_awlen     (i_s_awlen),
    .i_awsize    (i_s_awsize),
    .i_awburst   (i_s_awburst),
    .i_awvalid   (i_s_awvalid),
    .o_awready   (o_s_awready),
    .i_wdata     (i_s_wdata),
    .i_wstrb     (i_s_wstrb),
    .i_wlast     (i_s_wlast),
    .i_wvalid    (i_s_wvalid),
    .o_wready    (o_s_wready),
    .o_bid       (o_s_bid),
    .o_bresp     (o_s_bresp),
    .o_bvalid    (o_s_bvalid),
    .i_bready    (i_s_bready),
    .i_arid      (i_s_arid),
    .i_araddr    (i_s_araddr),
    .i_arlen     (i_s_arlen),
    .i_arsize    (i_s_arsize),
    .i_arburst   (i_s_arburst),
    .i_arvalid   (i_s_arvalid),
    .o_arready   (o_s_arready),
    .o_rid       (o_s_rid),
    .o_rdata     (o_s_rdata),
    .o_rresp     (o_s_rresp),
    .o_rlast     (o_s_rlast),
    .o_rvalid    (o_s_rvalid),
    .i_rready    (i_s_rready),
    .o_fetch_check(tcm_check),
    .i_ecc_check (1'b1),
    .i_init_start(1'b0),
    .o_init_busy (tcm_init_busy),
    .i_inject_valid(1'b0),
    .i_inject_mask('0),
    .o_inject_taken(tcm_inject_taken),
    .o_event_write(tcm_event_write),
    .o_event_read(tcm_event_read),
    .i_cbuf_wb_valid(1'b0),
    .i_cbuf_wb_loc('0),
    .i_cbuf_wb_row('0),
    .o_cbuf_wb_grant(tcm_cbuf_grant),
    .i_scrub_valid(1'b0),
    .i_scrub_write(1'b0),
    .i_scrub_loc('0),
    .i_scrub_row('0),
    .o_scrub_grant(tcm_scrub_grant),
    .o_scrub_rdata(tcm_scrub_rdata),
    .o_write_valid(tcm_write_valid),
    .o_write_loc (tcm_write_loc)
  );

  assign fetch_tcm_check       = tcm_check;
  assign fetch_tcm_init_busy   = tcm_init_busy;
  assign fetch_tcm_write_valid = tcm_write_valid;
  assign fetch_tcm_write_loc   = tcm_write_loc;

  // loop: loop stack, loop buffer and replay
  logic                      d_valid;
  bundle_t                   d_bundle;
  logic                      d_ready;
  logic                      d_load;
  bundle_t                   d_load_bundle;
  loop_stack_t               deliver_lstack;
  loop_stack_t               inflight_next_lstack;
  logic                      inflight_next_valid;
  logic [1:0]                inflight_loop_pop;
  logic                      inflight_faulted;

  gsi_loop u_loop (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_lbuf_en         (lbuf_en),
    .i_cfg_write       (cfg_write),
    .i_d_valid         (d_valid),
    .i_d_bundle        (d_bundle),
    .i_d_load          (d_load),
    .i_d_load_bundle   (d_load_bundle),
    .i_x_valid         (raw_valid),
    .i_x_pred_taken    (raw.pred_taken),
    .i_x_corrected     (x_corrected),
    .o_d_ready         (d_ready),
    .o_hold            (replay_hold),
    .o_cut_hold        (cut_hold),
    .o_decomp_hold     (decomp_hold),
    .o_valid           (out_valid),
    .o_bundle          (out_bundle),
    .i_deliver         (deliver),
    .o_lstack          (deliver_lstack),
    .i_exe_redirect    (i_exe_redirect),
    .i_exe_valid       (i_exe_valid),
    .i_exe_taken       (i_exe_taken),
    .i_exe_again       (i_exe_again),
    .i_exe_loop_save   (i_exe_loop_save),
    .i_exe_loop_restore(i_exe_loop_restore),
    .i_exe_loop_stack  (i_exe_loop_stack),
    .i_exe_restart     (inflight_restart),
    .i_exe_next_lstack (inflight_next_lstack),
    .i_exe_next_valid  (inflight_next_valid),
    .i_exe_loop_pop    (inflight_loop_pop),
    .i_exe_faulted     (inflight_faulted),
    .o_loop_stack      (o_loop_stack),
    .o_restart_valid   (exe_restart_valid),
    .o_restart         (exe_restart),
    .o_loop_restart_valid(loop_restart_valid),
    .i_parked          (park_begun),
    .i_wake            (i_wake),
    .i_wake_pending    (wake_pending),
    .o_wake_taken      (loop_wake_taken),
    .o_wake_clear      (wake_clear),
    .o_loop_park       (loop_park),
    .o_loop_release    (loop_release),
    .o_park_defer      (loop_park_defer),
    .o_replay_parked   (replay_parked)
  );

  // The fetch side, the FTG and the decompressor stay idle while the loop buffer delivers.
`ifndef SYNTHESIS
  a_replay_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replay_hold |-> !(tcm_en || (xip_lookup != '0) || t_valid));
`endif
  // loop end

  // decompressor and output register
  gsi_decomp #(
    .DECOMP_EN(DECOMP_EN)
  ) u_decomp (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (flush),
    .i_raw_valid (raw_valid),
    .i_raw       (raw),
    .o_raw_ready (raw_ready),
    .o_valid     (d_valid),
    .o_bundle    (d_bundle),
    .i_ready     (d_ready),
    .i_hold      (decomp_hold),
    .o_load      (d_load),
    .o_load_bundle(d_load_bundle),
    .i_dict_we   (dict_we),
    .i_dict_addr (dict_addr),
    .i_dict_wdata(dict_wdata),
    .o_dict_rdata(dict_rdata)
  );

  // in-flight queue
  gsi_inflight u_inflight (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_deliver          (deliver),
    .i_deliver_bundle   (out_bundle),
    .i_deliver_lstack   (deliver_lstack),
    .o_full             (inflight_full),
    .i_exe_valid        (i_exe_valid),
    .i_exe_redirect     (i_exe_redirect),
    .i_exe_target       (i_exe_target),
    .i_exe_taken        (i_exe_taken),
    .i_exe_train        (i_exe_train),
    .i_exe_again        (i_exe_again),
    .o_restart          (inflight_restart),
    .o_restart_next_lstack(inflight_next_lstack),
    .o_restart_next_valid(inflight_next_valid),
    .o_restart_loop_pop (inflight_loop_pop),
    .o_restart_faulted  (inflight_faulted),
    .o_train_valid      (train_valid),
    .o_train            (train),
    .o_wait_resolved    (wait_resolved)
  );

  // bundle port
  // Valid and ready outputs are gated with the reset so that no transfer is offered in any reset cycle
  // Only the port is gated with the reset. A delivery seen inside in a reset cycle only reaches
  // state that the same reset clears, and it keeps the reset off the paths into fetch.
  assign o_bundle_valid      = out_valid && !inflight_full && i_rst_n;
  assign deliver             = out_valid && !inflight_full && i_bundle_ready && !i_exe_redirect;
  assign o_bundle_addr       = {out_bundle.pc, 1'b0};
  assign o_bundle_len        = out_bundle.len;
  assign o_bundle_header     = out_bundle.header;
  assign o_bundle_slot       = out_bundle.slot;
  assign o_bundle_slot_valid = out_bundle.slot_valid;
  assign o_bundle_pred_next  = {out_bundle.pred_next, 1'b0};
  assign o_bundle_fault      = out_bundle.fault;

  // xip: external path and Q-Channel
  if (XIP_EN) begin : g_xip
    // The cache's ECC ports stay idle until the correction buffer and the scrubber are wired.
    struct packed {
      gsi_ecc_pkg::ecc_row_check_t [1:0]   l_check;
      logic [1:0]                          l_macro;
      logic [1:0]                          l_way;
      logic                                cbuf_wb_grant;
      logic                                scrub_grant;
      gsi_ecc_pkg::ecc_row_t               scrub_rdata;
      logic [IC_WAYS-1:0]                  scrub_line_valid;
      line_addr_t [IC_WAYS-1:0]            scrub_line_addr;
      logic [IC_WAYS-1:0][1:0]             write_en;
      logic [IC_WAYS-1:0][1:0][IC_SET_W-1:0] write_set;
      logic [2:0]                          clear_valid;
      logic [2:0]                          clear_way;
      logic [2:0][IC_SET_W-1:0]            clear_set;
      logic                                clear_all;
    } xip_ecc;
    logic unused_xip_ecc;
    assign unused_xip_ecc = ^xip_ecc;

    gsi_xip #(
      .KEYSTREAM_EN  (KEYSTREAM_EN),
      .TCM_BANK_BYTES(TCM_BANK_BYTES),
      .TCM_BASE      (TCM_BASE)
    ) u_xip (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_region_cfg     (region_cfg),
      .i_prefetch_en    (prefetch_en),
      .i_cache_lock     (cache_lock),
      .i_cache_inv_valid(cache_inv_valid),
      .i_cache_inv      (cache_inv),
      .o_inv_busy       (inv_busy),
      .i_key_write_valid(key_write_valid),
      .i_key_write      (key_write),
      .i_zeroize        (zeroize),
      .i_key_size       (key_size),
      .o_key_started    (key_started),
      .o_key_loaded     (key_loaded),
      .o_key_zeroized   (key_zeroized),
      .i_run            (xip_run),
      .o_outstanding    (xip_outstanding),
      .o_demand_waiting (demand_waiting),
      .i_flush          (flush),
      .i_park           (fix_restart_valid && fix_restart.park),
      .i_parked         (prefetch_parked),
      .i_wake           (i_wake),
      .i_lookup         (xip_lookup),
      .i_lookup_pkt     (xip_pkt),
      .i_lookup_next    (xip_next),
      .i_lookup_attr    (xip_attr),
      .i_lookup_entry   (xip_entry),
      .i_lookup_drop    (xip_drop),
      .i_restart        (xip_restart),
      .o_lookup_ok      (xip_ok),
      .o_l_data         (xip_data),
      .o_l_beat_valid   (xip_beat_valid),
      .o_l_beat_fault   (xip_beat_fault),
      .o_l_id           (xip_id),
      .o_l_defer        (xip_defer),
      .o_defer_done     (defer_done),
      .o_defer_id       (defer_id),
      .o_fwd_data       (fwd_data),
      .o_fwd_valid      (fwd_valid),
      .o_fwd_fault      (fwd_fault),
      .o_m_arid         (o_m_arid),
      .o_m_araddr       (o_m_araddr),
      .o_m_arlen        (o_m_arlen),
      .o_m_arsize       (o_m_arsize),
      .o_m_arburst      (o_m_arburst),
      .o_m_arcache      (o_m_arcache),
      .o_m_arprot       (o_m_arprot),
      .o_m_arvalid      (o_m_arvalid),
      .i_m_arready      (i_m_arready),
      .i_m_rid          (i_m_rid),
      .i_m_rdata        (i_m_rdata),
      .i_m_rresp        (i_m_rresp),
      .i_m_rlast        (i_m_rlast),
      .i_m_rvalid       (i_m_rvalid),
      .o_m_rready       (o_m_rready),
      .o_l_check        (xip_ecc.l_check),
      .o_l_macro        (xip_ecc.l_macro),
      .o_l_way          (xip_ecc.l_way),
      .i_fetch_inv_valid(1'b0),
      .i_fetch_inv_way  (1'b0),
      .i_fetch_inv_set  ('0),
      .i_scrub_inv_valid(1'b0),
      .i_scrub_inv_way  (1'b0),
      .i_scrub_inv_set  ('0),
      .i_cbuf_wb_valid  (1'b0),
      .i_cbuf_wb_loc    ('0),
      .i_cbuf_wb_row    ('0),
      .o_cbuf_wb_grant  (xip_ecc.cbuf_wb_grant),
      .i_scrub_valid    (1'b0),
      .i_scrub_write    (1'b0),
      .i_scrub_loc      ('0),
      .i_scrub_row      ('0),
      .o_scrub_grant    (xip_ecc.scrub_grant),
      .o_scrub_rdata    (xip_ecc.scrub_rdata),
      .i_scrub_set      ('0),
      .o_scrub_line_valid(xip_ecc.scrub_line_valid),
      .o_scrub_line_addr(xip_ecc.scrub_line_addr),
      .o_write_en       (xip_ecc.write_en),
      .o_write_set      (xip_ecc.write_set),
      .o_clear_valid    (xip_ecc.clear_valid),
      .o_clear_way      (xip_ecc.clear_way),
      .o_clear_set      (xip_ecc.clear_set),
      .o_clear_all      (xip_ecc.clear_all)
    );
  end else begin : g_no_xip
    assign inv_busy        = 1'b0;
    assign key_loaded      = '0;
    assign key_zeroized    = '0;
    assign key_started     = '0;
    assign xip_outstanding = 1'b0;
    assign demand_waiting  = 1'b0;
    assign xip_ok          = 1'b0;
    assign xip_defer       = '0;
    assign defer_done      = '0;
    assign defer_id        = '0;
    assign xip_data        = '0;
    assign xip_beat_valid  = '0;
    assign xip_beat_fault  = {4{FAULT_NONE}};
    assign xip_id          = '0;
    assign fwd_data        = '0;
    assign fwd_valid       = '0;
    assign fwd_fault       = {(XREADS * LINE_BEATS){FAULT_NONE}};
    assign o_m_arid        = '0;
    assign o_m_araddr      = '0;
    assign o_m_arlen       = '0;
    assign o_m_arsize      = '0;
    assign o_m_arburst     = '0;
    assign o_m_arcache     = '0;
    assign o_m_arprot      = '0;
    assign o_m_arvalid     = 1'b0;
    assign o_m_rready      = i_rst_n;

    logic unused_xip;
    assign unused_xip = ^{prefetch_en, cache_lock, cache_inv_valid, cache_inv, key_write_valid,
                          key_write, zeroize, key_size, xip_run, xip_lookup, xip_pkt, xip_next, xip_attr,
                          xip_entry,
                          xip_drop, xip_restart, prefetch_parked,
                          i_m_arready, i_m_rid, i_m_rdata, i_m_rresp, i_m_rlast, i_m_rvalid,
                          KEYSTREAM_EN};
  end

  gsi_qchannel u_qchannel (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_qreq_n        (i_qreq_n),
    .i_outstanding   (xip_outstanding),
    .i_demand_waiting(demand_waiting),
    .o_qaccept_n     (o_qaccept_n),
    .o_qdeny         (o_qdeny),
    .o_qactive       (o_qactive),
    .o_run           (xip_run),
    .o_stopped       (qstopped)
  );

  assign cfg_write_ok = qstopped && delivery_held;
  // xip end

  // assertions
`ifndef SYNTHESIS
  a_deliver_needs_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deliver |-> out_valid);
  a_bundle_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bundle_valid && !i_bundle_ready && !i_exe_redirect) |=> (o_bundle_valid || inflight_full));
`endif

endmodule
