// External path: instruction cache, prefetcher, external fetch port and keystream engine
module gsi_xip
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
#(
    parameter bit                 KEYSTREAM_EN   = 1'b1,
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  region_cfg_t    [   REGIONS-1:0]                               i_region_cfg,
    input  logic                                                          i_prefetch_en,
    input  logic           [   IC_WAYS-1:0]                               i_cache_lock,
    input  logic                                                          i_cache_inv_valid,
    input  cache_inv_t                                                    i_cache_inv,
    output logic                                                          o_inv_busy,
    input  logic                                                          i_key_write_valid,
    input  key_write_t                                                    i_key_write,
    input  logic           [ KEY_SLOTS-1:0]                               i_zeroize,
    input  logic           [ KEY_SLOTS-1:0]                               i_key_size,
    output logic           [ KEY_SLOTS-1:0]                               o_key_started,
    output logic           [ KEY_SLOTS-1:0]                               o_key_loaded,
    output logic           [ KEY_SLOTS-1:0]                               o_key_zeroized,
    input  logic                                                          i_run,
    output logic                                                          o_outstanding,
    output logic                                                          o_demand_waiting,
    input  logic                                                          i_flush,
    input  logic                                                          i_park,
    input  logic                                                          i_parked,
    input  logic                                                          i_wake,
    input  logic           [           1:0]                               i_lookup,
    input  pkt_addr_t                                                     i_lookup_pkt,
    input  pkt_addr_t                                                     i_lookup_next,
    input  pkt_attr_t      [           1:0]                               i_lookup_attr,
    input  parcel_idx_t    [           1:0]                               i_lookup_entry,
    input  logic           [           1:0]                               i_lookup_drop,
    input  logic                                                          i_restart,
    output logic                                                          o_lookup_ok,
    output packet_t        [           1:0]                               o_l_data,
    output logic           [           1:0][           1:0]               o_l_beat_valid,
    output fault_e         [           1:0][           1:0]               o_l_beat_fault,
    output xid_t           [           1:0]                               o_l_id,
    output logic           [           1:0]                               o_l_defer,
    output logic           [           1:0]                               o_defer_done,
    output xid_t           [           1:0]                               o_defer_id,
    output beat_t          [    XREADS-1:0][LINE_BEATS-1:0]               o_fwd_data,
    output logic           [    XREADS-1:0][LINE_BEATS-1:0]               o_fwd_valid,
    output fault_e         [    XREADS-1:0][LINE_BEATS-1:0]               o_fwd_fault,
    output xid_t                                                          o_m_arid,
    output logic           [AXI_ADDR_W-1:0]                               o_m_araddr,
    output logic           [           7:0]                               o_m_arlen,
    output logic           [           2:0]                               o_m_arsize,
    output logic           [           1:0]                               o_m_arburst,
    output logic           [           3:0]                               o_m_arcache,
    output logic           [           2:0]                               o_m_arprot,
    output logic                                                          o_m_arvalid,
    input  logic                                                          i_m_arready,
    input  xid_t                                                          i_m_rid,
    input  beat_t                                                         i_m_rdata,
    input  logic           [           1:0]                               i_m_rresp,
    input  logic                                                          i_m_rlast,
    input  logic                                                          i_m_rvalid,
    output logic                                                          o_m_rready,
    output ecc_row_check_t [           1:0]                               o_l_check,
    output logic           [           1:0]                               o_l_macro,
    output logic           [           1:0]                               o_l_way,
    input  logic                                                          i_fetch_inv_valid,
    input  logic                                                          i_fetch_inv_way,
    input  logic           [  IC_SET_W-1:0]                               i_fetch_inv_set,
    input  logic                                                          i_scrub_inv_valid,
    input  logic                                                          i_scrub_inv_way,
    input  logic           [  IC_SET_W-1:0]                               i_scrub_inv_set,
    input  logic                                                          i_cbuf_wb_valid,
    input  ecc_loc_t                                                      i_cbuf_wb_loc,
    input  ecc_row_t                                                      i_cbuf_wb_row,
    output logic                                                          o_cbuf_wb_grant,
    input  logic                                                          i_scrub_valid,
    input  logic                                                          i_scrub_write,
    input  ecc_loc_t                                                      i_scrub_loc,
    input  ecc_row_t                                                      i_scrub_row,
    output logic                                                          o_scrub_grant,
    output ecc_row_t                                                      o_scrub_rdata,
    input  logic           [  IC_SET_W-1:0]                               i_scrub_set,
    output logic           [   IC_WAYS-1:0]                               o_scrub_line_valid,
    output line_addr_t     [   IC_WAYS-1:0]                               o_scrub_line_addr,
    output logic           [   IC_WAYS-1:0][           1:0]               o_write_en,
    output logic           [   IC_WAYS-1:0][           1:0][IC_SET_W-1:0] o_write_set,
    output logic           [           2:0]                               o_clear_valid,
    output logic           [           2:0]                               o_clear_way,
    output logic           [           2:0][  IC_SET_W-1:0]               o_clear_set,
    output logic                                                          o_clear_all
);

  // cache to external port
  logic   [XREADS-1:0]                 req_valid;
  xread_t [XREADS-1:0]                 req;
  logic   [XREADS-1:0]                 req_issued;
  logic   [XREADS-1:0]                 read_free;
  logic   [XREADS-1:0]                 req_held;
  logic   [XREADS-1:0]                 beat_hold;
  logic                                beat_valid;
  xbeat_t                              beat;

  // prefetcher to cache
  logic                                pf_valid;
  xread_t                              pf;
  logic                                pf_done;
  logic                                pf_stop;

  // keystream
  logic                                ks_issue_valid;
  xread_t                              ks_issue;
  logic   [XREADS-1:0][LINE_BEATS-1:0] ks_done;
  logic   [XREADS-1:0][LINE_BEATS-1:0] ks_killed;
  beat_t  [XREADS-1:0][LINE_BEATS-1:0] ks_data;

  gsi_icache u_icache (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lookup          (i_lookup),
      .i_lookup_pkt      (i_lookup_pkt),
      .i_lookup_next     (i_lookup_next),
      .i_lookup_attr     (i_lookup_attr),
      .i_lookup_entry    (i_lookup_entry),
      .i_lookup_drop     (i_lookup_drop),
      .i_restart         (i_restart),
      .i_region_cfg      (i_region_cfg),
      .i_key_loaded      (o_key_loaded),
      .o_lookup_ok       (o_lookup_ok),
      .o_l_data          (o_l_data),
      .o_l_beat_valid    (o_l_beat_valid),
      .o_l_beat_fault    (o_l_beat_fault),
      .o_l_id            (o_l_id),
      .o_l_defer         (o_l_defer),
      .o_defer_done      (o_defer_done),
      .o_defer_id        (o_defer_id),
      .o_fwd_data        (o_fwd_data),
      .o_fwd_valid       (o_fwd_valid),
      .o_fwd_fault       (o_fwd_fault),
      .i_pf_valid        (pf_valid),
      .i_pf              (pf),
      .o_pf_done         (pf_done),
      .i_lock            (i_cache_lock),
      .i_inv_valid       (i_cache_inv_valid),
      .i_inv             (i_cache_inv),
      .o_inv_busy        (o_inv_busy),
      .i_zeroize         (i_zeroize),
      .o_req_valid       (req_valid),
      .o_req             (req),
      .i_req_issued      (req_issued),
      .i_read_free       (read_free),
      .i_req_held        (req_held),
      .o_beat_hold       (beat_hold),
      .i_pf_stop         (pf_stop),
      .i_beat_valid      (beat_valid),
      .i_beat            (beat),
      .i_run             (i_run),
      .o_demand_waiting  (o_demand_waiting),
      .o_l_check         (o_l_check),
      .o_l_macro         (o_l_macro),
      .o_l_way           (o_l_way),
      .i_fetch_inv_valid (i_fetch_inv_valid),
      .i_fetch_inv_way   (i_fetch_inv_way),
      .i_fetch_inv_set   (i_fetch_inv_set),
      .i_scrub_inv_valid (i_scrub_inv_valid),
      .i_scrub_inv_way   (i_scrub_inv_way),
      .i_scrub_inv_set   (i_scrub_inv_set),
      .i_cbuf_wb_valid   (i_cbuf_wb_valid),
      .i_cbuf_wb_loc     (i_cbuf_wb_loc),
      .i_cbuf_wb_row     (i_cbuf_wb_row),
      .o_cbuf_wb_grant   (o_cbuf_wb_grant),
      .i_scrub_valid     (i_scrub_valid),
      .i_scrub_write     (i_scrub_write),
      .i_scrub_loc       (i_scrub_loc),
      .i_scrub_row       (i_scrub_row),
      .o_scrub_grant     (o_scrub_grant),
      .o_scrub_rdata     (o_scrub_rdata),
      .i_scrub_set       (i_scrub_set),
      .o_scrub_line_valid(o_scrub_line_valid),
      .o_scrub_line_addr (o_scrub_line_addr),
      .o_write_en        (o_write_en),
      .o_write_set       (o_write_set),
      .o_clear_valid     (o_clear_valid),
      .o_clear_way       (o_clear_way),
      .o_clear_set       (o_clear_set),
      .o_clear_all       (o_clear_all)
  );

  gsi_prefetch #(
      .TCM_BANK_BYTES(TCM_BANK_BYTES),
      .TCM_BASE      (TCM_BASE)
  ) u_prefetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_region_cfg (i_region_cfg),
      .i_enable     (i_prefetch_en),
      .i_run        (i_run),
      .i_key_loaded (o_key_loaded),
      .i_flush      (i_flush),
      .i_park       (i_park),
      .i_parked     (i_parked),
      .i_wake       (i_wake),
      .i_lookup     (i_lookup),
      .i_lookup_pkt (i_lookup_pkt),
      .i_lookup_next(i_lookup_next),
      .i_lookup_attr(i_lookup_attr),
      .o_pf_valid   (pf_valid),
      .o_pf         (pf),
      .i_pf_done    (pf_done),
      .o_stop       (pf_stop)
  );

  gsi_xfetch #(
      .KEYSTREAM_EN(KEYSTREAM_EN)
  ) u_xfetch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (req_valid),
      .i_req           (req),
      .o_req_issued    (req_issued),
      .o_read_free     (read_free),
      .o_req_held      (req_held),
      .i_beat_hold     (beat_hold),
      .i_run           (i_run),
      .o_outstanding   (o_outstanding),
      .o_ks_issue_valid(ks_issue_valid),
      .o_ks_issue      (ks_issue),
      .i_ks_done       (ks_done),
      .i_ks_killed     (ks_killed),
      .i_ks_data       (ks_data),
      .o_m_arid        (o_m_arid),
      .o_m_araddr      (o_m_araddr),
      .o_m_arlen       (o_m_arlen),
      .o_m_arsize      (o_m_arsize),
      .o_m_arburst     (o_m_arburst),
      .o_m_arcache     (o_m_arcache),
      .o_m_arprot      (o_m_arprot),
      .o_m_arvalid     (o_m_arvalid),
      .i_m_arready     (i_m_arready),
      .i_m_rid         (i_m_rid),
      .i_m_rdata       (i_m_rdata),
      .i_m_rresp       (i_m_rresp),
      .i_m_rlast       (i_m_rlast),
      .i_m_rvalid      (i_m_rvalid),
      .o_m_rready      (o_m_rready),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat)
  );

  if (KEYSTREAM_EN) begin : g_keystream
    gsi_keystream u_keystream (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_key_write_valid(i_key_write_valid),
        .i_key_write      (i_key_write),
        .i_zeroize        (i_zeroize),
        .i_key_size       (i_key_size),
        .o_key_started    (o_key_started),
        .o_key_loaded     (o_key_loaded),
        .o_key_zeroized   (o_key_zeroized),
        .i_issue_valid    (ks_issue_valid),
        .i_issue          (ks_issue),
        .o_entry_done     (ks_done),
        .o_entry_killed   (ks_killed),
        .o_entry_data     (ks_data)
    );
  end else begin : g_no_keystream
    // Without the engine no slot is ever loaded, so no encrypted read is requested.
    assign o_key_loaded   = '0;
    assign o_key_zeroized = '0;
    assign o_key_started  = '0;
    assign ks_done        = '0;
    assign ks_killed      = '0;
    assign ks_data        = '0;

    logic unused_keys;
    assign unused_keys = ^{i_key_write_valid, i_key_write, i_key_size, ks_issue_valid, ks_issue};
  end

  // assertions
`ifndef SYNTHESIS
  // From the first stopped cycle on, a prefetch read on AR can only be one presented before.
  a_prefetch_stopped_on_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((pf_stop || !i_run) && o_m_arvalid && (o_m_arid >= xid_t'(XREADS / 2))) |->
    ($past(
      o_m_arvalid && !i_m_arready
  ) && ($past(
      o_m_arid
  ) == o_m_arid)));
`endif

endmodule
