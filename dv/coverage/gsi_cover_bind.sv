// Cover modules bound into the design

bind gsi_ifu gsi_ifu_port_cover u_port_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_bundle_valid (o_bundle_valid),
    .i_bundle_ready (i_bundle_ready),
    .i_bundle_addr  (o_bundle_addr),
    .i_bundle_len   (o_bundle_len),
    .i_bundle_header(o_bundle_header),
    .i_bundle_fault (o_bundle_fault),
    .i_exe_redirect (i_exe_redirect),
    .i_m_arid       (o_m_arid),
    .i_m_araddr     (o_m_araddr),
    .i_m_arvalid    (o_m_arvalid),
    .i_m_arready    (i_m_arready),
    .i_m_rid        (i_m_rid),
    .i_m_rresp      (i_m_rresp),
    .i_m_rlast      (i_m_rlast),
    .i_m_rvalid     (i_m_rvalid),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pready       (o_pready),
    .i_qreq_n       (i_qreq_n),
    .i_qaccept_n    (o_qaccept_n),
    .i_qactive      (o_qactive),
    .i_replay       (u_loop.u_replay.rep_r)
);

bind gsi_ifu gsi_scrub_port_cover #(
    .ROWS(TCM_BANK_BYTES / 32)
) u_scrub_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_s_awvalid(i_s_awvalid),
    .i_s_awready(o_s_awready),
    .i_s_arvalid(i_s_arvalid),
    .i_s_arready(o_s_arready),
    .i_s_rvalid (o_s_rvalid),
    .i_s_rready (i_s_rready),
    .i_s_rresp  (o_s_rresp),
    .i_s_rlast  (o_s_rlast),
    .i_s_bvalid (o_s_bvalid),
    .i_s_bresp  (o_s_bresp),
    .i_psel     (i_psel),
    .i_penable  (i_penable),
    .i_pwrite   (i_pwrite),
    .i_paddr    (i_paddr),
    .i_pwdata   (i_pwdata),
    .i_pready   (o_pready),
    .i_irq      (o_irq),
    .i_replay   (u_loop.u_replay.rep_r)
);

bind gsi_ifu gsi_dict_port_cover u_dict_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pwdata      (i_pwdata),
    .i_pready      (o_pready),
    .i_pslverr     (o_pslverr),
    .i_exe_redirect(i_exe_redirect),
    .i_bundle_valid(o_bundle_valid),
    .i_bundle_ready(i_bundle_ready),
    .i_qreq_n      (i_qreq_n),
    .i_qaccept_n   (o_qaccept_n),
    .i_replay      (u_loop.u_replay.rep_r)
);

bind gsi_aligner gsi_aligner_cover u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cut         (cut),
    .i_straddle    (straddle),
    .i_head        (head_r),
    .i_occupancy   (occ_r),
    .i_live        (live_r),
    .i_req_in_tcm  ({i_req_attr[1].in_tcm, i_req_attr[0].in_tcm}),
    .i_l_beat_valid(i_l_beat_valid),
    .i_l_defer     (i_l_defer),
    .i_drop        (x_drop),
    .i_stop        (stop_r)
);

bind gsi_ftq gsi_ftq_cover u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_flush    (i_flush),
    .i_fix_valid(i_fix_valid),
    .i_count    (count)
);

bind gsi_inflight gsi_inflight_cover u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_full        (o_full),
    .i_exe_redirect(i_exe_redirect)
);

bind gsi_loop gsi_loop_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (o_valid),
    .i_deliver_ok    (deliver_ok),
    .i_setup_push    (setup_push),
    .i_depth         (depth),
    .i_setup_buffered(setup.buffered),
    .i_setup_count   (setup.count),
    .i_lbuf_en       (i_lbuf_en),
    .i_back          (back_mask),
    .i_pops          (pops),
    .i_replay        (u_replay.rep_r),
    .i_drop_capture  (drop_capture),
    .i_overflow      (overflow),
    .i_is_transfer   (is_xfer),
    .i_is_setup      (is_setup),
    .i_capture_valid (u_capture.cap_valid_r),
    .i_config_drop   (cfg_drop ||
                      (i_cfg_write && !u_replay.rep_r && (u_replay.gate_r == GATE_NONE))),
    .i_exe_redirect  (i_exe_redirect)
);

bind gsi_icache gsi_icache_cover u_cover (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_lookup            (i_lookup),
    .i_lane_fault        (lane_fault),
    .i_lane_hit          (lane_hit),
    .i_lane_join         (lane_join),
    .i_lane_join_prefetch({lane_join_id[1][1], lane_join_id[0][1]}),
    .i_lane_new          (u_lookup.lane_new),
    .i_lane_alloc        (lane_alloc),
    .i_lane_defer        (u_lookup.lane_defer),
    .i_lane_key_missing  ({
      i_lookup_attr[1].hit && i_lookup_attr[1].encrypted && !i_key_loaded[i_lookup_attr[1].key_slot],
      i_lookup_attr[0].hit && i_lookup_attr[0].encrypted && !i_key_loaded[i_lookup_attr[0].key_slot]
    }),
    .i_lane_key_slot     ({i_lookup_attr[1].key_slot, i_lookup_attr[0].key_slot}),
    .i_buffer_busy       (fb_busy_r),
    .i_inv_valid         (inv_valid_r),
    .i_inv_line          (inv_r.inv_line),
    .i_inv_all           (inv_r.inv_all),
    .i_lock              (i_lock),
    .i_install           (wr_start && victim_ok),
    .i_victim_way        (victim_way)
);

bind gsi_keystream gsi_keystream_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_loaded     (o_key_loaded),
    .i_zeroized   (o_key_zeroized),
    .i_zeroize    (i_zeroize),
    .i_size       (i_key_size),
    .i_issue_valid(i_issue_valid && i_issue.encrypted),
    .i_issue_slot (i_issue.key_slot),
    .i_in_valid   (in_block.valid && !in_block.killed),
    .i_in_size    (in_block.size),
    .i_first_valid(stage_r[0].valid && !stage_r[0].killed),
    .i_first_size (stage_r[0].size),
    .i_in_flight  (slot_in_flight)
);

bind gsi_regs gsi_regs_cover u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_size_write     (access && write_r && (select_r == SEL_KEY_SIZE) && full_strobe_r
                       && !removed_r),
    .i_size_change    (key_size_change_r),
    .i_started        (i_key_started),
    .i_zeroized       (i_key_zeroized),
    .i_long_word_write(access && write_r && (select_r == SEL_KEY_WORD) && key_long_word_r
                       && full_strobe_r && !removed_r && !key_locked[key_slot_r]),
    .i_word_slot      (key_slot_r),
    .i_size           (key_size_r)
);

bind gsi_ram_ecc gsi_ecc_row_cover #(
    .ADDR_W(ADDR_W)
) u_ecc_cover (
    .i_clk  (i_clk),
    .i_en   (i_en),
    .i_we   (i_we),
    .i_addr (i_addr),
    .i_wdata(i_wdata),
    .i_rdata(o_rdata)
);

bind gsi_fetch_ecc gsi_fetch_ecc_cover u_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_flush            (i_flush),
    .i_tcm_write_valid  (i_tcm_write_valid),
    .i_tcm_write_loc    (i_tcm_write_loc),
    .i_tcm_init         (i_tcm_init),
    .i_cache_write_en   (i_cache_write_en),
    .i_cache_write_set  (i_cache_write_set),
    .i_cache_clear_valid(i_cache_clear_valid),
    .i_cache_clear_way  (i_cache_clear_way),
    .i_cache_clear_set  (i_cache_clear_set),
    .i_cache_clear_all  (i_cache_clear_all),
    .i_live             (i_live),
    .i_lane_loc         ({lane_entry[1].loc, lane_entry[0].loc}),
    .i_head             (i_head),
    .i_occ              (i_occ),
    .i_ring_loc         ({ring_r[3].loc, ring_r[2].loc, ring_r[1].loc, ring_r[0].loc}),
    .i_x_first          (i_x_first),
    .i_x_loc            (x_loc_r),
    .i_x_used           (x_used_r),
    .i_retry            (o_retry),
    .i_beat_ce          (beat_ce),
    .i_beat_ue          (beat_ue),
    .i_beat_stale       (beat_stale)
);

bind gsi_correction_buffer gsi_correction_buffer_cover u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc_valid (i_alloc_valid),
    .i_lookup_valid(i_lookup_valid),
    .i_lookup_loc  (i_lookup_loc),
    .i_valid       (valid_r),
    .i_loc         (loc_r),
    .i_stay        (stay),
    .i_pending     (pending_r),
    .i_replaced    ((alloc_keep[0] ? alloc_take[0] : '0) | (alloc_keep[1] ? alloc_take[1] : '0)),
    .i_wb_taken    (wb_taken),
    .i_wb_slot     (wb_slot_r)
);

bind gsi_scrub gsi_scrub_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_write_due (state_r == S_WRITE),
    .i_write_drop(write_drop)
);
