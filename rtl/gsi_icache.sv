// Instruction cache
//
// Two ways of 128 sets with 32-byte lines. The lookup compares the flop tags of both lines of a
// block in A while the data macros of both ways are read, and L takes the hit way's data or the
// beats of the line buffer that the packet waits for. Every read ID owns a line buffer that
// collects its beats and forwards them to the fetch buffer, and the line writer installs complete,
// clean lines one at a time. Each data row holds the check bits of its two words, and a hit passes
// them to L beside the data.
module gsi_icache
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
(
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  logic           [          1:0]                               i_lookup,
    input  pkt_addr_t                                                    i_lookup_pkt,
    input  pkt_addr_t                                                    i_lookup_next,
    input  pkt_attr_t      [          1:0]                               i_lookup_attr,
    input  parcel_idx_t    [          1:0]                               i_lookup_entry,
    input  logic           [          1:0]                               i_lookup_drop,
    input  logic                                                         i_restart,
    input  region_cfg_t    [  REGIONS-1:0]                               i_region_cfg,
    input  logic           [KEY_SLOTS-1:0]                               i_key_loaded,
    output logic                                                         o_lookup_ok,
    output packet_t        [          1:0]                               o_l_data,
    output logic           [          1:0][           1:0]               o_l_beat_valid,
    output fault_e         [          1:0][           1:0]               o_l_beat_fault,
    output xid_t           [          1:0]                               o_l_id,
    output logic           [          1:0]                               o_l_defer,
    output logic           [          1:0]                               o_defer_done,
    output xid_t           [          1:0]                               o_defer_id,
    output beat_t          [   XREADS-1:0][LINE_BEATS-1:0]               o_fwd_data,
    output logic           [   XREADS-1:0][LINE_BEATS-1:0]               o_fwd_valid,
    output fault_e         [   XREADS-1:0][LINE_BEATS-1:0]               o_fwd_fault,
    input  logic                                                         i_pf_valid,
    input  xread_t                                                       i_pf,
    output logic                                                         o_pf_done,
    input  logic           [  IC_WAYS-1:0]                               i_lock,
    input  logic                                                         i_inv_valid,
    input  cache_inv_t                                                   i_inv,
    output logic                                                         o_inv_busy,
    input  logic           [KEY_SLOTS-1:0]                               i_zeroize,
    output logic           [   XREADS-1:0]                               o_req_valid,
    output xread_t         [   XREADS-1:0]                               o_req,
    input  logic           [   XREADS-1:0]                               i_req_issued,
    input  logic           [   XREADS-1:0]                               i_read_free,
    input  logic           [   XREADS-1:0]                               i_req_held,
    output logic           [   XREADS-1:0]                               o_beat_hold,
    input  logic                                                         i_pf_stop,
    input  logic                                                         i_beat_valid,
    input  xbeat_t                                                       i_beat,
    input  logic                                                         i_run,
    output logic                                                         o_demand_waiting,
    output ecc_row_check_t [          1:0]                               o_l_check,
    output logic           [          1:0]                               o_l_macro,
    output logic           [          1:0]                               o_l_way,
    input  logic                                                         i_fetch_inv_valid,
    input  logic                                                         i_fetch_inv_way,
    input  logic           [ IC_SET_W-1:0]                               i_fetch_inv_set,
    input  logic                                                         i_scrub_inv_valid,
    input  logic                                                         i_scrub_inv_way,
    input  logic           [ IC_SET_W-1:0]                               i_scrub_inv_set,
    input  logic                                                         i_cbuf_wb_valid,
    input  ecc_loc_t                                                     i_cbuf_wb_loc,
    input  ecc_row_t                                                     i_cbuf_wb_row,
    output logic                                                         o_cbuf_wb_grant,
    input  logic                                                         i_scrub_valid,
    input  logic                                                         i_scrub_write,
    input  ecc_loc_t                                                     i_scrub_loc,
    input  ecc_row_t                                                     i_scrub_row,
    output logic                                                         o_scrub_grant,
    output ecc_row_t                                                     o_scrub_rdata,
    input  logic           [ IC_SET_W-1:0]                               i_scrub_set,
    output logic           [  IC_WAYS-1:0]                               o_scrub_line_valid,
    output line_addr_t     [  IC_WAYS-1:0]                               o_scrub_line_addr,
    output logic           [  IC_WAYS-1:0][           1:0]               o_write_en,
    output logic           [  IC_WAYS-1:0][           1:0][IC_SET_W-1:0] o_write_set,
    output logic           [          2:0]                               o_clear_valid,
    output logic           [          2:0]                               o_clear_way,
    output logic           [          2:0][  IC_SET_W-1:0]               o_clear_set,
    output logic                                                         o_clear_all
);

  typedef enum logic [1:0] {
    LANE_HIT,
    LANE_FAULT,
    LANE_WAIT
  } lane_kind_e;

  // Invalidate and zeroize strobes come straight from the APB access phase, so they are
  // registered here and act one cycle after the write.
  logic                       inv_valid_r;
  cache_inv_t                 inv_r;
  logic       [KEY_SLOTS-1:0] zeroize_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_valid_r <= 1'b0;
      zeroize_r   <= '0;
    end else begin
      inv_valid_r <= i_inv_valid;
      zeroize_r   <= i_zeroize;
    end
  end

  always_ff @(posedge i_clk) begin
    inv_r <= i_inv;
  end

  // lookup
  line_addr_t [         1:0]                 lane_line;
  logic       [         1:0]                 lane_hit;
  logic       [         1:0]                 lane_way;
  logic       [         1:0]                 lane_fault;
  fault_e     [         1:0]                 lane_fault_code;
  logic       [         1:0]                 lane_join;
  xid_t       [         1:0]                 lane_join_id;
  logic       [         1:0]                 lane_join_next;
  xid_t       [         1:0]                 lane_id;
  logic       [         1:0]                 lane_deferred;
  logic       [         1:0]                 lane_alloc;
  xid_t       [         1:0]                 lane_alloc_id;
  xread_t     [  XREADS-1:0]                 load_read;
  logic       [         1:0]                 defer_valid_r;
  logic       [         1:0]                 defer_grant;
  logic       [         1:0]                 defer_covered_now;
  logic       [         1:0]                 defer_killed_now;
  logic                                      pf_alloc;
  logic                                      pf_next;
  xid_t                                      pf_id;
  logic                                      victim_ok;
  logic                                      victim_way;

  // line buffers
  beat_t      [  XREADS-1:0][LINE_BEATS-1:0] fwd_data;
  logic       [  XREADS-1:0][LINE_BEATS-1:0] fwd_valid;
  fault_e     [  XREADS-1:0][LINE_BEATS-1:0] fwd_fault;
  logic       [  XREADS-1:0]                 fb_busy_r;
  logic       [  XREADS-1:0]                 fb_req_r;
  xread_t     [  XREADS-1:0]                 fb_read_r;
  beat_t      [  XREADS-1:0][LINE_BEATS-1:0] fb_data_r;
  logic       [  XREADS-1:0]                 fb_full;
  logic       [  XREADS-1:0]                 fb_clean;
  logic       [  XREADS-1:0]                 fb_live;
  logic       [  XREADS-1:0]                 fb_free;
  logic       [  XREADS-1:0]                 fb_cover_now;
  logic       [  XREADS-1:0]                 fb_kill_now;
  logic       [  XREADS-1:0]                 fb_alloc;
  logic       [  XREADS-1:0]                 fb_cancel;
  logic       [  XREADS-1:0]                 nx_valid_r;
  xread_t                                    nx_read_r         [XREADS];
  logic       [  XREADS-1:0]                 nx_live;
  logic       [  XREADS-1:0]                 nx_free;
  logic       [  XREADS-1:0]                 req_wanted;

  // line writer and data macros
  logic                                      wr_active_r;
  xid_t                                      wr_id_r;
  logic                                      wr_way_r;
  logic                                      wr_start;
  xid_t                                      wr_start_id;
  logic       [IC_SET_W-1:0]                 start_set;
  logic                                      wr_abort;
  logic                                      wr_install;
  line_addr_t                                wr_line;
  ecc_row_t   [ IC_WAYS-1:0][           1:0] ram_rdata;

  // lane results held for L
  lane_kind_e [         1:0]                 l_kind_r;
  logic       [         1:0]                 l_defer_r;
  logic       [         1:0]                 l_next_r;
  logic       [         1:0]                 l_way_r;
  logic       [         1:0]                 l_macro_r;
  logic       [         1:0]                 l_half_r;
  fault_e     [         1:0]                 l_fault_r;
  xid_t       [         1:0]                 l_id_r;

  gsi_icache_lookup u_lookup (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_lookup           (i_lookup),
      .i_lookup_pkt       (i_lookup_pkt),
      .i_lookup_next      (i_lookup_next),
      .i_lookup_attr      (i_lookup_attr),
      .i_lookup_entry     (i_lookup_entry),
      .i_lookup_drop      (i_lookup_drop),
      .i_restart          (i_restart),
      .i_region_cfg       (i_region_cfg),
      .i_key_loaded       (i_key_loaded),
      .o_lookup_ok        (o_lookup_ok),
      .o_defer_done       (o_defer_done),
      .o_defer_id         (o_defer_id),
      .i_pf_valid         (i_pf_valid),
      .i_pf               (i_pf),
      .o_pf_done          (o_pf_done),
      .i_lock             (i_lock),
      .i_inv_valid        (inv_valid_r),
      .i_inv              (inv_r),
      .i_zeroize          (zeroize_r),
      .i_fb_live          (fb_live),
      .i_fb_free          (fb_free),
      .i_fb_read          (fb_read_r),
      .i_nx_live          (nx_live),
      .i_nx_free          (nx_free),
      .i_nx_read          (nx_read_r),
      .i_wr_start         (wr_start),
      .i_wr_start_id      (wr_start_id),
      .i_wr_start_set     (start_set),
      .i_wr_install       (wr_install),
      .i_wr_line          (wr_line),
      .i_wr_way           (wr_way_r),
      .i_wr_id            (wr_id_r),
      .o_victim_ok        (victim_ok),
      .o_victim_way       (victim_way),
      .o_lane_line        (lane_line),
      .o_lane_hit         (lane_hit),
      .o_lane_way         (lane_way),
      .o_lane_fault       (lane_fault),
      .o_lane_fault_code  (lane_fault_code),
      .o_lane_join        (lane_join),
      .o_lane_join_id     (lane_join_id),
      .o_lane_join_next   (lane_join_next),
      .o_lane_id          (lane_id),
      .o_lane_deferred    (lane_deferred),
      .o_lane_alloc       (lane_alloc),
      .o_lane_alloc_id    (lane_alloc_id),
      .o_load_read        (load_read),
      .o_defer_valid      (defer_valid_r),
      .o_defer_grant      (defer_grant),
      .o_defer_covered_now(defer_covered_now),
      .o_defer_killed_now (defer_killed_now),
      .o_pf_alloc         (pf_alloc),
      .o_pf_next          (pf_next),
      .o_pf_id            (pf_id),
      .i_ecc_inv_valid    ({i_scrub_inv_valid, i_fetch_inv_valid}),
      .i_ecc_inv_way      ({i_scrub_inv_way, i_fetch_inv_way}),
      .i_ecc_inv_set      ({i_scrub_inv_set, i_fetch_inv_set}),
      .i_query_set        (i_scrub_set),
      .o_query_valid      (o_scrub_line_valid),
      .o_query_line       (o_scrub_line_addr),
      .o_clear_valid      (o_clear_valid),
      .o_clear_way        (o_clear_way),
      .o_clear_set        (o_clear_set),
      .o_clear_all        (o_clear_all)
  );

  gsi_icache_fill u_fill (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_lookup           (i_lookup),
      .i_lookup_drop      (i_lookup_drop),
      .i_restart          (i_restart),
      .i_inv_valid        (inv_valid_r),
      .i_inv              (inv_r),
      .i_zeroize          (zeroize_r),
      .i_lane_join        (lane_join),
      .i_lane_join_id     (lane_join_id),
      .i_lane_join_next   (lane_join_next),
      .i_lane_alloc       (lane_alloc),
      .i_lane_alloc_id    (lane_alloc_id),
      .i_load_read        (load_read),
      .i_defer_grant      (defer_grant),
      .i_defer_alloc      (o_defer_done),
      .i_defer_alloc_id   (o_defer_id),
      .i_defer_covered_now(defer_covered_now),
      .i_defer_killed_now (defer_killed_now),
      .i_pf_alloc         (pf_alloc),
      .i_pf_next          (pf_next),
      .i_pf_id            (pf_id),
      .i_wr_active        (wr_active_r),
      .i_wr_id            (wr_id_r),
      .i_wr_abort         (wr_abort),
      .i_wr_install       (wr_install),
      .i_wr_start         (wr_start),
      .i_wr_start_id      (wr_start_id),
      .i_victim_ok        (victim_ok),
      .o_fwd_data         (fwd_data),
      .o_fwd_valid        (o_fwd_valid),
      .o_fwd_fault        (fwd_fault),
      .o_line_valid       (fwd_valid),
      .o_inv_busy         (o_inv_busy),
      .o_req_valid        (o_req_valid),
      .o_req              (o_req),
      .i_req_issued       (i_req_issued),
      .i_read_free        (i_read_free),
      .i_req_held         (i_req_held),
      .o_beat_hold        (o_beat_hold),
      .i_pf_stop          (i_pf_stop),
      .i_beat_valid       (i_beat_valid),
      .i_beat             (i_beat),
      .i_run              (i_run),
      .o_fb_busy          (fb_busy_r),
      .o_fb_req           (fb_req_r),
      .o_fb_read          (fb_read_r),
      .o_fb_data          (fb_data_r),
      .o_fb_full          (fb_full),
      .o_fb_clean         (fb_clean),
      .o_fb_live          (fb_live),
      .o_fb_free          (fb_free),
      .o_fb_cover_now     (fb_cover_now),
      .o_fb_kill_now      (fb_kill_now),
      .o_fb_alloc         (fb_alloc),
      .o_fb_cancel        (fb_cancel),
      .o_nx_valid         (nx_valid_r),
      .o_nx_read          (nx_read_r),
      .o_nx_live          (nx_live),
      .o_nx_free          (nx_free),
      .o_req_wanted       (req_wanted)
  );

  assign o_fwd_data  = fwd_data;
  assign o_fwd_fault = fwd_fault;

  gsi_icache_writer u_writer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lookup       (i_lookup),
      .i_lookup_half  (i_lookup_pkt[0]),
      .i_lane_line    (lane_line),
      .i_fb_busy      (fb_busy_r),
      .i_fb_full      (fb_full),
      .i_fb_clean     (fb_clean),
      .i_fb_cover_now (fb_cover_now),
      .i_fb_kill_now  (fb_kill_now),
      .i_fb_read      (fb_read_r),
      .i_fb_data      (fb_data_r),
      .i_victim_ok    (victim_ok),
      .i_victim_way   (victim_way),
      .o_wr_active    (wr_active_r),
      .o_wr_id        (wr_id_r),
      .o_wr_way       (wr_way_r),
      .o_wr_start     (wr_start),
      .o_wr_start_id  (wr_start_id),
      .o_wr_start_set (start_set),
      .o_wr_abort     (wr_abort),
      .o_wr_install   (wr_install),
      .o_wr_line      (wr_line),
      .o_ram_rdata    (ram_rdata),
      .i_cbuf_wb_valid(i_cbuf_wb_valid),
      .i_cbuf_wb_loc  (i_cbuf_wb_loc),
      .i_cbuf_wb_row  (i_cbuf_wb_row),
      .o_cbuf_wb_grant(o_cbuf_wb_grant),
      .i_scrub_valid  (i_scrub_valid),
      .i_scrub_write  (i_scrub_write),
      .i_scrub_loc    (i_scrub_loc),
      .i_scrub_row    (i_scrub_row),
      .o_scrub_grant  (o_scrub_grant),
      .o_scrub_rdata  (o_scrub_rdata),
      .o_write_en     (o_write_en),
      .o_write_set    (o_write_set)
  );

  // lane results for L
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      l_kind_r[lane]  <= lane_fault[lane] ? LANE_FAULT : lane_hit[lane] ? LANE_HIT : LANE_WAIT;
      l_way_r[lane]   <= lane_way[lane];
      l_macro_r[lane] <= i_lookup[lane] && lane_hit[lane] && !lane_fault[lane];
      l_half_r[lane]  <= i_lookup_pkt[0] ^ 1'(lane);
      l_fault_r[lane] <= lane_fault_code[lane];
      l_id_r[lane]    <= lane_id[lane];
      l_defer_r[lane] <= lane_deferred[lane];
      l_next_r[lane]  <= lane_join[lane] && lane_join_next[lane];
    end
  end

  // The macro word that L takes is registered one-hot, so the macro outputs pass one AND-OR level.
  // A select decoded in L from way, half and kind, with a whole packet behind it, sat on the
  // aligner's cut path. The line buffer word is picked by a one-hot ID and a one-hot half, which
  // keeps the tag compare behind the half select out of the ID register's input.
  logic [1:0][IC_WAYS-1:0][1:0] l_word_r;
  logic [1:0][ XREADS-1:0]      l_wait_id_r;
  logic [1:0][        1:0]      l_wait_half_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int way = 0; way < IC_WAYS; way++) begin
        for (int half = 0; half < 2; half++) begin
          l_word_r[lane][way][half] <= !lane_fault[lane] &&
              (lane_hit[lane] || lane_deferred[lane]) && (lane_way[lane] == 1'(way)) &&
              ((i_lookup_pkt[0] ^ 1'(lane)) == 1'(half));
        end
      end
      for (int id = 0; id < XREADS; id++) begin
        l_wait_id_r[lane][id] <= lane_id[lane] == xid_t'(id);
      end
      for (int half = 0; half < 2; half++) begin
        l_wait_half_r[lane][half] <= !lane_fault[lane] && !lane_hit[lane] && !lane_deferred[lane] &&
            ((i_lookup_pkt[0] ^ 1'(lane)) == 1'(half));
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_l_id[lane] = l_id_r[lane];
      o_l_defer[lane] = (l_kind_r[lane] == LANE_WAIT) && l_defer_r[lane];
      o_l_data[lane] = '0;
      o_l_check[lane] = '0;
      for (int way = 0; way < IC_WAYS; way++) begin
        for (int half = 0; half < 2; half++) begin
          if (l_word_r[lane][way][half]) begin
            o_l_data[lane]  = o_l_data[lane] | ram_rdata[way][half].data;
            o_l_check[lane] = o_l_check[lane] | ram_rdata[way][half].check;
          end
        end
      end
      // A lane that joined the complete line ahead of a next read still takes that line.
      for (int id = 0; id < XREADS; id++) begin
        for (int half = 0; half < 2; half++) begin
          for (int beat = 0; beat < 2; beat++) begin
            if (l_wait_id_r[lane][id] && l_wait_half_r[lane][half]) begin
              o_l_data[lane][AXI_DATA_W*beat+:AXI_DATA_W] =
                  o_l_data[lane][AXI_DATA_W*beat+:AXI_DATA_W] | fwd_data[id][{1'(half), 1'(beat)}];
            end
          end
        end
      end
      o_l_beat_valid[lane] = 2'b11;
      o_l_beat_fault[lane] = {FAULT_NONE, FAULT_NONE};
      if (l_kind_r[lane] == LANE_FAULT) begin
        o_l_beat_fault[lane] = {l_fault_r[lane], l_fault_r[lane]};
      end else if (l_defer_r[lane]) begin
        o_l_beat_valid[lane] = 2'b00;
      end else if (l_kind_r[lane] == LANE_WAIT) begin
        for (int beat = 0; beat < 2; beat++) begin
          o_l_beat_valid[lane][beat] = fwd_valid[l_id_r[lane]][{l_half_r[lane], 1'(beat)}] &&
                                       !(l_next_r[lane] && nx_valid_r[l_id_r[lane]]);
          o_l_beat_fault[lane][beat] = fwd_fault[l_id_r[lane]][{l_half_r[lane], 1'(beat)}];
        end
      end
    end
  end

  assign o_demand_waiting = (|(fb_req_r & req_wanted) || |defer_valid_r) && !i_run;

  // A lane whose words come from a data macro carries the check bits read with them. The line
  // buffer's beats have none, and the fetch takes them as clean.
  assign o_l_macro = l_macro_r;
  assign o_l_way = l_way_r;

  // assertions
`ifndef SYNTHESIS
  localparam int unsigned DEMAND = 2;

  a_install_complete_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_install |-> (fb_full[wr_id_r] && fb_clean[wr_id_r] &&
                    !(fb_req_r[wr_id_r] && !nx_valid_r[wr_id_r]) &&
                    !fb_cover_now[wr_id_r] && !fb_kill_now[wr_id_r]));

  // Cycles in which a miss has waited deferred since the external port freed a demand read, or
  // the cache cancelled it, while that buffer was not allocated again. A restart drops the
  // deferred misses, so the count starts again. The bound covers a line write already under way,
  // the line of buffer 0 and then the line of the freed buffer.
  localparam int unsigned DEFER_BOUND = 10;

  logic                   defer_waiting;
  logic [DEMAND-1:0]      defer_released_r;
  logic [DEMAND-1:0][3:0] defer_age_r;

  assign defer_waiting = (defer_valid_r != '0) && !i_restart;

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < DEMAND; id++) begin
      if (!i_rst_n || fb_alloc[id]) begin
        defer_released_r[id] <= 1'b0;
        defer_age_r[id]      <= '0;
      end else if (i_read_free[id] || fb_cancel[id]) begin
        defer_released_r[id] <= 1'b1;
        defer_age_r[id]      <= 4'(defer_waiting);
      end else if (!defer_waiting) begin
        defer_age_r[id] <= '0;
      end else if (defer_released_r[id] && (defer_age_r[id] != '1)) begin
        defer_age_r[id] <= defer_age_r[id] + 4'd1;
      end
    end
  end

  for (genvar id = 0; id < DEMAND; id++) begin : g_defer_checks
    a_deferred_miss_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      defer_released_r[id] |-> (defer_age_r[id] <= 4'(DEFER_BOUND)));
  end

  // one-hot data selects against the lane state they stand for
  for (genvar lane = 0; lane < 2; lane++) begin : g_select_checks
    logic [IC_WAYS-1:0][1:0] word_expected;

    always_comb begin
      word_expected = '0;
      if ((l_kind_r[lane] != LANE_FAULT) && (l_defer_r[lane] || (l_kind_r[lane] == LANE_HIT))) begin
        word_expected[l_way_r[lane]][l_half_r[lane]] = 1'b1;
      end
    end

    a_data_select_decoded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (l_word_r[lane] == word_expected) && (l_wait_id_r[lane] == (XREADS'(1) << l_id_r[lane])) &&
      ((l_wait_half_r[lane] != '0) == ((l_kind_r[lane] == LANE_WAIT) && !l_defer_r[lane])) &&
      ((l_wait_half_r[lane] == '0) || (l_wait_half_r[lane] == (2'b01 << l_half_r[lane]))));
  end
`endif

endmodule
