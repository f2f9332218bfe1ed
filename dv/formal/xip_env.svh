// Instruction cache with the fetch side and the external port as the specification describes them

  typedef logic [2:0] count_t;

  pkt_addr_t                                lookup_next;
  logic                                     lookup_ok;
  packet_t     [     1:0]                   l_data;
  logic        [     1:0][           1:0]   l_beat_valid;
  fault_e      [     1:0][           1:0]   l_beat_fault;
  xid_t        [     1:0]                   l_id;
  logic        [     1:0]                   l_defer;
  logic        [     1:0]                   defer_done;
  xid_t        [     1:0]                   defer_id;
  beat_t       [XREADS-1:0][LINE_BEATS-1:0] fwd_data;
  logic        [XREADS-1:0][LINE_BEATS-1:0] fwd_valid;
  fault_e      [XREADS-1:0][LINE_BEATS-1:0] fwd_fault;
  logic                                     pf_done;
  logic                                     inv_busy;
  logic        [XREADS-1:0]                 req_valid;
  xread_t      [XREADS-1:0]                 req;
  logic        [XREADS-1:0]                 req_issued;
  logic        [XREADS-1:0]                 read_free;
  logic        [XREADS-1:0]                 req_held;
  logic        [XREADS-1:0]                 beat_hold;
  logic                                     demand_waiting;
  logic                                     beat_valid;
  xbeat_t                                   beat;

  assign lookup_next = i_lookup_pkt + pkt_addr_t'(1);

  gsi_icache u_icache (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lookup        (i_lookup),
      .i_lookup_pkt    (i_lookup_pkt),
      .i_lookup_next   (lookup_next),
      .i_lookup_attr   (i_lookup_attr),
      .i_lookup_entry  (i_lookup_entry),
      .i_lookup_drop   (i_lookup_drop),
      .i_restart       (i_restart),
      .i_region_cfg    (i_region_cfg),
      .i_key_loaded    (i_key_loaded),
      .o_lookup_ok     (lookup_ok),
      .o_l_data        (l_data),
      .o_l_beat_valid  (l_beat_valid),
      .o_l_beat_fault  (l_beat_fault),
      .o_l_id          (l_id),
      .o_l_defer       (l_defer),
      .o_defer_done    (defer_done),
      .o_defer_id      (defer_id),
      .o_fwd_data      (fwd_data),
      .o_fwd_valid     (fwd_valid),
      .o_fwd_fault     (fwd_fault),
      .i_pf_valid      (i_pf_valid),
      .i_pf            (i_pf),
      .o_pf_done       (pf_done),
      .i_lock          (i_lock),
      .i_inv_valid     (i_inv_valid),
      .i_inv           (i_inv),
      .o_inv_busy      (inv_busy),
      .i_zeroize       (i_zeroize),
      .o_req_valid     (req_valid),
      .o_req           (req),
      .i_req_issued    (req_issued),
      .i_read_free     (read_free),
      .i_req_held      (req_held),
      .o_beat_hold     (beat_hold),
      .i_pf_stop       (i_pf_stop),
      .i_beat_valid    (beat_valid),
      .i_beat          (beat),
      .i_run           (i_run),
      .o_demand_waiting(demand_waiting),
      .o_l_check         (),
      .o_l_macro         (),
      .o_l_way           (),
      .i_fetch_inv_valid (1'b0),
      .i_fetch_inv_way   (1'b0),
      .i_fetch_inv_set   ('0),
      .i_scrub_inv_valid (1'b0),
      .i_scrub_inv_way   (1'b0),
      .i_scrub_inv_set   ('0),
      .i_cbuf_wb_valid   (1'b0),
      .i_cbuf_wb_loc     ('0),
      .i_cbuf_wb_row     ('0),
      .o_cbuf_wb_grant   (),
      .i_scrub_valid     (1'b0),
      .i_scrub_write     (1'b0),
      .i_scrub_loc       ('0),
      .i_scrub_row       ('0),
      .o_scrub_grant     (),
      .o_scrub_rdata     (),
      .i_scrub_set       ('0),
      .o_scrub_line_valid(),
      .o_scrub_line_addr (),
      .o_write_en        (),
      .o_write_set       (),
      .o_clear_valid     (),
      .o_clear_way       (),
      .o_clear_set       (),
      .o_clear_all       ()
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // The external port presents at most one new read a cycle, in run and only a requested one, and
  // holds it until the bus takes it. It hands over the beats of an issued read in burst order, at
  // most one a cycle and none while the cache holds them, and frees the ID once the last beat has
  // been handed over.
  logic                    present_r;
  xid_t                    present_id_r;
  xread_t                  present_req_r;
  logic       [XREADS-1:0] owned_r;
  count_t     [XREADS-1:0] count_r;
  beat_idx_t  [XREADS-1:0] first_r;
  line_addr_t [XREADS-1:0] line_r;
  logic                    ar_valid;
  xid_t                    ar_id;
  logic                    ar_done;

  assign ar_valid = present_r || i_present;
  assign ar_id    = present_r ? present_id_r : i_present_id;
  assign ar_done  = ar_valid && i_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= 1'b0;
      owned_r   <= '0;
      count_r   <= '0;
    end else begin
      present_r     <= ar_valid && !i_issue;
      present_id_r  <= ar_id;
      present_req_r <= req[ar_id];
      for (int id = 0; id < XREADS; id++) begin
        if (read_free[id]) owned_r[id] <= 1'b0;
      end
      if (beat_valid) count_r[beat.id] <= count_r[beat.id] + count_t'(1);
      if (ar_done) begin
        owned_r[ar_id] <= 1'b1;
        count_r[ar_id] <= '0;
        first_r[ar_id] <= req[ar_id].beat;
        line_r[ar_id]  <= req[ar_id].line;
      end
    end
  end

  assign req_issued = {XREADS{ar_done}} & (XREADS'(1) << ar_id);
  assign req_held   = {XREADS{present_r}} & (XREADS'(1) << present_id_r);
  assign read_free  = i_free;
  assign beat_valid = i_beat;

  always_comb begin
    beat       = '0;
    beat.id    = i_beat_id;
    beat.beat  = first_r[i_beat_id] + beat_idx_t'(count_r[i_beat_id]);
    beat.last  = count_r[i_beat_id] == count_t'(LINE_BEATS - 1);
    beat.fault = i_beat_fault;
    beat.data  = i_beat_data;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_beat && (i_free == '0));
    if (i_present && !present_r) assume (req_valid[i_present_id] && i_run);
    if (i_beat) begin
      assume (owned_r[i_beat_id] && (count_r[i_beat_id] != count_t'(LINE_BEATS)));
      assume (!beat_hold[i_beat_id]);
      assume (i_beat_fault inside {FAULT_NONE, FAULT_BUS, FAULT_KEY});
    end
    for (int id = 0; id < XREADS; id++) begin
      if (i_free[id]) begin
        assume (owned_r[id]);
        assume ((count_r[id] == count_t'(LINE_BEATS)) ||
                ((count_r[id] == count_t'(LINE_BEATS - 1)) && i_beat && (i_beat_id == xid_t'(id))));
      end
    end

    // the fetch side looks up nothing while a miss is deferred
    if (i_lookup != 2'b00) assume (lookup_ok);

    // a stopped prefetcher offers nothing
    if (i_pf_stop) assume (!i_pf_valid);

    // lines 0 to 3, and line 4 for the second packet, so that lines meet often
    assume (i_lookup_pkt[PKT_W-1:3] == '0);
    assume (i_pf.line[LINE_ADDR_W-1:2] == '0);
    assume (i_inv.line[LINE_ADDR_W-1:2] == '0);
  end

  // Every allocation of a read ID. It waits for its read to issue, or to be cancelled or dropped
  // before the bus sees it, collects the beats that the port hands over, and is dirty once an
  // invalidate or zeroize covers it or a beat comes with a fault. The read is taken from the
  // cache's request in the cycle after the allocation.
  logic       [XREADS-1:0]                 alloc;
  logic       [XREADS-1:0]                 dropped;
  logic       [XREADS-1:0]                 fresh_r;
  xread_t     [XREADS-1:0]                 read_r;
  xread_t     [XREADS-1:0]                 read_now;
  logic       [XREADS-1:0]                 waiting_r;
  logic       [XREADS-1:0]                 issued_r;
  logic       [XREADS-1:0]                 installed_r;
  logic       [XREADS-1:0]                 dirty_r;
  logic       [XREADS-1:0]                 dirty_kept;
  logic       [XREADS-1:0]                 dirty_now;
  logic       [XREADS-1:0]                 install_now;
  logic       [XREADS-1:0][LINE_BEATS-1:0] got_r;
  logic       [       1:0]                 defer_dirty_r;
  logic       [       1:0]                 defer_dirty_now;

  // A prefetch ID that takes its next read while its buffer still holds the line of the read
  // before keeps that earlier allocation here until the next read's first beat arrives.
  logic       [XREADS-1:0]                 prev_valid_r;
  logic       [XREADS-1:0]                 prev_installed_r;
  logic       [XREADS-1:0]                 prev_dirty_r;
  logic       [XREADS-1:0]                 prev_dirty_now;
  logic       [XREADS-1:0][LINE_BEATS-1:0] prev_got_r;
  xread_t     [XREADS-1:0]                 prev_read_r;
  line_addr_t [XREADS-1:0]                 prev_line_r;

  assign alloc   = u_icache.u_fill.fb_alloc | u_icache.u_fill.nx_alloc;
  assign dropped = u_icache.u_fill.fb_cancel | u_icache.u_fill.stop_drop;

  // An invalidate or zeroize written in cycle w covers every read allocated up to cycle w, so it
  // is applied in cycle w+1 to the reads held then, and not to one allocated in that cycle.
  logic                 inv_valid_r;
  cache_inv_t           inv_r;
  logic [KEY_SLOTS-1:0] zeroize_r;

  always_ff @(posedge i_clk) begin
    inv_valid_r <= i_rst_n && i_inv_valid;
    inv_r       <= i_inv;
    zeroize_r   <= i_rst_n ? i_zeroize : '0;
  end

  function automatic logic covers(xread_t read);
    return (inv_valid_r && (inv_r.inv_all || (inv_r.inv_line && (inv_r.line == read.line)))) ||
           (read.encrypted && zeroize_r[read.key_slot]);
  endfunction

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      defer_dirty_now[entry] = u_icache.u_lookup.defer_valid_r[entry] &&
                               (defer_dirty_r[entry] ||
                                covers(u_icache.u_lookup.defer_read_r[entry]));
      if (u_icache.u_lookup.lane_defer[entry]) defer_dirty_now[entry] = 1'b0;
    end
    for (int id = 0; id < XREADS; id++) begin
      read_now[id]       = fresh_r[id] ? req[id] : read_r[id];
      dirty_kept[id]     = dirty_r[id] || covers(read_now[id]);
      dirty_now[id]      = dirty_kept[id];
      install_now[id]    = u_icache.u_writer.wr_install &&
                           (u_icache.u_writer.wr_id_r == xid_t'(id));
      prev_dirty_now[id] = prev_dirty_r[id] || covers(prev_read_r[id]);
      if (alloc[id]) begin
        dirty_now[id] = 1'b0;
        for (int entry = 0; entry < 2; entry++) begin
          if (u_icache.u_lookup.defer_alloc[entry] &&
              (u_icache.u_lookup.defer_alloc_id[entry] == xid_t'(id))) begin
            dirty_now[id] = defer_dirty_now[entry];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r          <= '0;
      waiting_r        <= '0;
      issued_r         <= '0;
      installed_r      <= '0;
      dirty_r          <= '0;
      got_r            <= '0;
      defer_dirty_r    <= '0;
      prev_valid_r     <= '0;
      prev_installed_r <= '0;
      prev_dirty_r     <= '0;
      prev_got_r       <= '0;
    end else begin
      fresh_r       <= alloc;
      dirty_r       <= dirty_now;
      prev_dirty_r  <= prev_dirty_now;
      defer_dirty_r <= defer_dirty_now;
      for (int id = 0; id < XREADS; id++) begin
        if (fresh_r[id]) read_r[id] <= req[id];
      end
      if (beat_valid) begin
        got_r[beat.id][beat.beat] <= 1'b1;
        if (beat.fault != FAULT_NONE) dirty_r[beat.id] <= 1'b1;
        prev_valid_r[beat.id] <= 1'b0;
      end
      for (int id = 0; id < XREADS; id++) begin
        if (install_now[id] && prev_valid_r[id]) prev_installed_r[id] <= 1'b1;
        if (install_now[id] && !prev_valid_r[id]) installed_r[id] <= 1'b1;
      end

      // A next read that finds an issued read on its ID moves that one to the earlier allocation.
      // One that follows a dropped next read leaves the earlier allocation where it is, and a
      // read on a free buffer has no earlier allocation.
      for (int id = 0; id < XREADS; id++) begin
        if (u_icache.u_fill.nx_alloc[id] && issued_r[id]) begin
          prev_valid_r[id]     <= 1'b1;
          prev_installed_r[id] <= installed_r[id] || (install_now[id] && !prev_valid_r[id]);
          prev_dirty_r[id]     <= dirty_kept[id];
          prev_got_r[id]       <= got_r[id];
          prev_read_r[id]      <= read_now[id];
          prev_line_r[id]      <= line_r[id];
        end
        if (u_icache.u_fill.fb_alloc[id]) prev_valid_r[id] <= 1'b0;
        if (alloc[id]) begin
          waiting_r[id]   <= 1'b1;
          issued_r[id]    <= 1'b0;
          installed_r[id] <= 1'b0;
          got_r[id]       <= '0;
        end

        // A deferred miss under a zeroized slot is cancelled in the cycle it gets its buffer, so
        // the drop goes after the allocation.
        if (dropped[id]) waiting_r[id] <= 1'b0;
      end
      if (ar_done) begin
        waiting_r[ar_id] <= 1'b0;
        issued_r[ar_id]  <= 1'b1;
      end
    end
  end
