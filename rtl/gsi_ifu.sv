// Greipstad-IFU top level.
// The FTG predicts 32-byte blocks into the fetch side, which reads them from the TCM, cuts bundles
// and hands them to the decompressor, whose output register drives the bundle port. The in-flight
// queue tracks delivered bundles until execute resolves them and restores the predictors on a
// redirect.
module gsi_ifu
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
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
  output logic                    o_irq,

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
  logic                      dict_alt;
  logic [DICT_IDX_W-1:0]     dict_addr;
  logic [31:0]               dict_wdata;
  logic [31:0]               dict_rdata;
  logic                      dict_swap;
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

  // ECC control and events
  logic                      ecc_check;
  logic                      scrub_en;
  logic [3:0]                scrub_interval;
  logic                      init_start;
  logic                      init_busy;
  logic                      inject_valid;
  ecc_row_check_t            inject_mask;
  logic                      inject_taken;
  ecc_event_t                fetch_event;
  ecc_event_t                tcm_write_event;
  ecc_event_t                tcm_read_event;
  ecc_event_t                scrub_event;
  logic                      scrub_pass_done;

  // ECC check bits beside the fetched data
  ecc_row_check_t [1:0]      tcm_check;
  ecc_row_check_t [1:0]      xip_check;
  logic [1:0]                xip_macro;
  logic [1:0]                xip_way;

  // row write broadcasts
  logic                      tcm_write_valid;
  ecc_loc_t                  tcm_write_loc;
  logic [IC_WAYS-1:0][1:0]   cache_write_en;
  logic [IC_WAYS-1:0][1:0][IC_SET_W-1:0] cache_write_set;
  logic [2:0]                cache_clear_valid;
  logic [2:0]                cache_clear_way;
  logic [2:0][IC_SET_W-1:0]  cache_clear_set;
  logic                      cache_clear_all;

  // correction write-back, routed by the array of its row
  logic                      cbuf_wb_valid;
  ecc_loc_t                  cbuf_wb_loc;
  ecc_row_t                  cbuf_wb_row;
  logic                      tcm_cbuf_wb_valid;
  logic                      cache_cbuf_wb_valid;
  logic                      tcm_cbuf_wb_grant;
  logic                      cache_cbuf_wb_grant;

  // fetch-side cache invalidate and the scrubber's probe
  logic                      fetch_inv_valid;
  logic                      fetch_inv_way;
  logic [IC_SET_W-1:0]       fetch_inv_set;
  ecc_loc_t                  probe_loc;
  logic                      probe_hit;

  // scrubber
  logic                      scrub_tcm_valid;
  logic                      scrub_tcm_write;
  logic                      scrub_cache_valid;
  logic                      scrub_cache_write;
  ecc_loc_t                  scrub_loc;
  ecc_row_t                  scrub_row;
  logic                      scrub_tcm_grant;
  logic                      scrub_cache_grant;
  ecc_row_t                  scrub_tcm_rdata;
  ecc_row_t                  scrub_cache_rdata;
  logic [IC_SET_W-1:0]       scrub_query_set;
  logic [IC_WAYS-1:0]        scrub_line_valid;
  line_addr_t [IC_WAYS-1:0]  scrub_line_addr;
  logic                      scrub_inv_valid;
  logic                      scrub_inv_way;
  logic [IC_SET_W-1:0]       scrub_inv_set;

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
    .o_dict_alt       (dict_alt),
    .o_dict_addr      (dict_addr),
    .o_dict_wdata     (dict_wdata),
    .i_dict_rdata     (dict_rdata),
    .o_dict_swap      (dict_swap),
    .i_exe_redirect   (i_exe_redirect),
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
    .i_fault_code     (out_bundle.fault),
    .o_ecc_check      (ecc_check),
    .o_scrub_en       (scrub_en),
    .o_scrub_interval (scrub_interval),
    .o_init_start     (init_start),
    .i_init_busy      (init_busy),
    .o_inject_valid   (inject_valid),
    .o_inject_mask    (inject_mask),
    .i_inject_taken   (inject_taken),
    .i_fetch_event    (fetch_event),
    .i_tcm_write_event(tcm_write_event),
    .i_tcm_read_event (tcm_read_event),
    .i_scrub_event    (scrub_event),
    .i_scrub_pass_done(scrub_pass_done),
    .o_irq            (o_irq)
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
    .i_ecc_check      (ecc_check),
    .i_tcm_check      (tcm_check),
    .i_tcm_init_busy  (init_busy),
    .i_l_check        (xip_check),
    .i_l_macro        (xip_macro),
    .i_l_way          (xip_way),
    .i_tcm_write_valid(tcm_write_valid),
    .i_tcm_write_loc  (tcm_write_loc),
    .i_cache_write_en (cache_write_en),
    .i_cache_write_set(cache_write_set),
    .i_cache_clear_valid(cache_clear_valid),
    .i_cache_clear_way(cache_clear_way),
    .i_cache_clear_set(cache_clear_set),
    .i_cache_clear_all(cache_clear_all),
    .o_cbuf_wb_valid  (cbuf_wb_valid),
    .o_cbuf_wb_loc    (cbuf_wb_loc),
    .o_cbuf_wb_row    (cbuf_wb_row),
    .i_cbuf_wb_grant  (tcm_cbuf_wb_grant || cache_cbuf_wb_grant),
    .o_fetch_inv_valid(fetch_inv_valid),
    .o_fetch_inv_way  (fetch_inv_way),
    .o_fetch_inv_set  (fetch_inv_set),
    .i_probe_loc      (probe_loc),
    .o_probe_hit      (probe_hit),
    .o_event          (fetch_event)
  );

  // correction write-back to the array that holds its row
  assign tcm_cbuf_wb_valid   = cbuf_wb_valid && !cbuf_wb_loc.cache;
  assign cache_cbuf_wb_valid = cbuf_wb_valid && cbuf_wb_loc.cache;

  // tightly coupled memory and loader port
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
    .o_fetch_check  (tcm_check),
    .i_ecc_check    (ecc_check),
    .i_init_start   (init_start),
    .o_init_busy    (init_busy),
    .i_inject_valid (inject_valid),
    .i_inject_mask  (inject_mask),
    .o_inject_taken (inject_taken),
    .o_event_write  (tcm_write_event),
    .o_event_read   (tcm_read_event),
    .i_cbuf_wb_valid(tcm_cbuf_wb_valid),
    .i_cbuf_wb_loc  (cbuf_wb_loc),
    .i_cbuf_wb_row  (cbuf_wb_row),
    .o_cbuf_wb_grant(tcm_cbuf_wb_grant),
    .i_scrub_valid  (scrub_tcm_valid),
    .i_scrub_write  (scrub_tcm_write),
    .i_scrub_loc    (scrub_loc),
    .i_scrub_row    (scrub_row),
    .o_scrub_grant  (scrub_tcm_grant),
    .o_scrub_rdata  (scrub_tcm_rdata),
    .o_write_valid  (tcm_write_valid),
    .o_write_loc    (tcm_write_loc)
  );

  // scrubber
  gsi_scrub #(
    .TCM_BANK_BYTES(TCM_BANK_BYTES),
    .TCM_BASE      (TCM_BASE),
    .XIP_EN        (XIP_EN)
  ) u_scrub (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_enable           (scrub_en),
    .i_check            (ecc_check),
    .i_interval         (scrub_interval),
    .i_replay_hold      (replay_hold),
    .i_init_busy        (init_busy),
    .o_tcm_valid        (scrub_tcm_valid),
    .o_tcm_write        (scrub_tcm_write),
    .o_loc              (scrub_loc),
    .o_row              (scrub_row),
    .i_tcm_grant        (scrub_tcm_grant),
    .i_tcm_rdata        (scrub_tcm_rdata),
    .o_cache_valid      (scrub_cache_valid),
    .o_cache_write      (scrub_cache_write),
    .i_cache_grant      (scrub_cache_grant),
    .i_cache_rdata      (scrub_cache_rdata),
    .o_query_set        (scrub_query_set),
    .i_line_valid       (scrub_line_valid),
    .i_line_addr        (scrub_line_addr),
    .o_cache_inv_valid  (scrub_inv_valid),
    .o_cache_inv_way    (scrub_inv_way),
    .o_cache_inv_set    (scrub_inv_set),
    .i_tcm_write_valid  (tcm_write_valid),
    .i_tcm_write_loc    (tcm_write_loc),
    .i_cache_write_en   (cache_write_en),
    .i_cache_write_set  (cache_write_set),
    .i_cache_clear_valid(cache_clear_valid),
    .i_cache_clear_way  (cache_clear_way),
    .i_cache_clear_set  (cache_clear_set),
    .i_cache_clear_all  (cache_clear_all),
    .o_probe_loc        (probe_loc),
    .i_probe_hit        (probe_hit),
    .o_event            (scrub_event),
    .o_pass_done        (scrub_pass_done)
  );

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

  // The fetch side, the FTG and the decompressor stay idle while the loop buffer delivers, and
  // so does every TCM and cache macro except for the loader and the line writer.
`ifndef SYNTHESIS
  a_replay_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replay_hold |-> !(tcm_en || (xip_lookup != '0) || t_valid
                      || cbuf_wb_valid || scrub_tcm_valid || scrub_cache_valid
                      || tcm_cbuf_wb_grant || cache_cbuf_wb_grant
                      || scrub_tcm_grant || scrub_cache_grant));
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
    .i_dict_alt  (dict_alt),
    .i_dict_addr (dict_addr),
    .i_dict_wdata(dict_wdata),
    .o_dict_rdata(dict_rdata),
    .i_dict_swap (dict_swap)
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
      .o_l_check        (xip_check),
      .o_l_macro        (xip_macro),
      .o_l_way          (xip_way),
      .i_fetch_inv_valid(fetch_inv_valid),
      .i_fetch_inv_way  (fetch_inv_way),
      .i_fetch_inv_set  (fetch_inv_set),
      .i_scrub_inv_valid(scrub_inv_valid),
      .i_scrub_inv_way  (scrub_inv_way),
      .i_scrub_inv_set  (scrub_inv_set),
      .i_cbuf_wb_valid  (cache_cbuf_wb_valid),
      .i_cbuf_wb_loc    (cbuf_wb_loc),
      .i_cbuf_wb_row    (cbuf_wb_row),
      .o_cbuf_wb_grant  (cache_cbuf_wb_grant),
      .i_scrub_valid    (scrub_cache_valid),
      .i_scrub_write    (scrub_cache_write),
      .i_scrub_loc      (scrub_loc),
      .i_scrub_row      (scrub_row),
      .o_scrub_grant    (scrub_cache_grant),
      .o_scrub_rdata    (scrub_cache_rdata),
      .i_scrub_set      (scrub_query_set),
      .o_scrub_line_valid(scrub_line_valid),
      .o_scrub_line_addr(scrub_line_addr),
      .o_write_en       (cache_write_en),
      .o_write_set      (cache_write_set),
      .o_clear_valid    (cache_clear_valid),
      .o_clear_way      (cache_clear_way),
      .o_clear_set      (cache_clear_set),
      .o_clear_all      (cache_clear_all)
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

    // no cache data array
    assign xip_check           = '0;
    assign xip_macro           = '0;
    assign xip_way             = '0;
    assign cache_cbuf_wb_grant = 1'b0;
    assign scrub_cache_grant   = 1'b0;
    assign scrub_cache_rdata   = '0;
    assign scrub_line_valid    = '0;
    assign scrub_line_addr     = '0;
    assign cache_write_en      = '0;
    assign cache_write_set     = '0;
    assign cache_clear_valid   = '0;
    assign cache_clear_way     = '0;
    assign cache_clear_set     = '0;
    assign cache_clear_all     = 1'b0;

    logic unused_xip;
    assign unused_xip = ^{prefetch_en, cache_lock, cache_inv_valid, cache_inv, key_write_valid,
                          key_write, zeroize, key_size, xip_run, xip_lookup, xip_pkt, xip_next, xip_attr,
                          xip_entry,
                          xip_drop, xip_restart, prefetch_parked,
                          i_m_arready, i_m_rid, i_m_rdata, i_m_rresp, i_m_rlast, i_m_rvalid,
                          fetch_inv_valid, fetch_inv_way, fetch_inv_set, cache_cbuf_wb_valid,
                          scrub_cache_valid, scrub_cache_write, scrub_query_set, scrub_inv_valid,
                          scrub_inv_way, scrub_inv_set, KEYSTREAM_EN};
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

  // write-back and scrub grants answer a request of their own array
  a_cbuf_grant_routed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!tcm_cbuf_wb_grant || tcm_cbuf_wb_valid) && (!cache_cbuf_wb_grant || cache_cbuf_wb_valid));
  a_scrub_grant_routed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!scrub_tcm_grant || scrub_tcm_valid) && (!scrub_cache_grant || scrub_cache_valid));
`endif

endmodule
