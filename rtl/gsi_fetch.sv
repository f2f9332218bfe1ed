// Fetch side: fetch target queue, fetch buffer and aligner
//
// The queue offers the next two packets of the predicted block stream, and each cycle the fetch
// reads as many of them as the buffer had free at the start of the cycle, provided they are
// consecutive. Counting free packets from registered state only keeps the cut and decode
// backpressure out of the path to the TCM enable. Packets outside the TCM are looked up in the
// cache in the same cycle, and one that misses is completed later from its line buffer.
module gsi_fetch
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
#(
    parameter bit                 DECOMP_EN      = 1'b1,
    parameter bit                 XIP_EN         = 1'b1,
    parameter int unsigned        TCM_BANK_BYTES = 65536,
    parameter logic        [31:0] TCM_BASE       = 32'h0000_0000
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic              i_hold,
    input  logic              i_cut_hold,
    input  logic              i_t_valid,
    input  logic              i_t_loaded,
    input  block_t            i_t_block,
    input  logic              i_t_kill,
    output logic              o_t_ready,
    input  logic              i_pred_valid,
    input  block_pred_t       i_pred,
    output logic              o_fix_valid,
    output restart_t          o_fix,
    output logic              o_btb_inval_valid,
    output pkt_addr_t         o_btb_inval_pkt,
    output logic              o_btb_inval_way,
    output logic              o_tcm_en,
    output pkt_addr_t         o_tcm_pkt,
    output logic              o_tcm_two,
    input  packet_t     [1:0] i_tcm_data,
    output logic        [1:0] o_xip_lookup,
    output pkt_addr_t         o_xip_pkt,
    output pkt_addr_t         o_xip_next,
    output pkt_attr_t   [1:0] o_xip_attr,
    output parcel_idx_t [1:0] o_xip_entry,
    output logic        [1:0] o_xip_drop,
    output logic              o_xip_restart,
    input  logic              i_xip_ok,
    input  packet_t     [1:0] i_xip_data,
    input  logic        [1:0][1:0] i_xip_beat_valid,
    input  fault_e      [1:0][1:0] i_xip_beat_fault,
    input  xid_t        [1:0] i_xip_id,
    input  logic        [1:0] i_xip_defer,
    input  logic        [1:0] i_defer_done,
    input  xid_t        [1:0] i_defer_id,
    input  beat_t       [XREADS-1:0][LINE_BEATS-1:0] i_fwd_data,
    input  logic        [XREADS-1:0][LINE_BEATS-1:0] i_fwd_valid,
    input  fault_e      [XREADS-1:0][LINE_BEATS-1:0] i_fwd_fault,
    output logic              o_raw_valid,
    output raw_bundle_t       o_raw,
    output pc_t               o_raw_seq_next,
    input  logic              i_raw_ready,
    // loop predictor pass-through
    input  loop_stack_t       i_lpred,
    input  logic              i_lbuf_en,
    output logic              o_front_valid,
    output pred_ckpt_t        o_front_ckpt,
    output logic              o_x_held,
    output logic              o_x_corrected,
    output logic              o_x_wait_parked,
    // ECC
    input  logic              i_ecc_check,
    input  ecc_row_check_t [1:0] i_tcm_check,
    input  logic              i_tcm_init_busy,
    input  ecc_row_check_t [1:0] i_l_check,
    input  logic        [1:0] i_l_macro,
    input  logic        [1:0] i_l_way,
    input  logic              i_tcm_write_valid,
    input  ecc_loc_t          i_tcm_write_loc,
    input  logic        [1:0][1:0] i_cache_write_en,
    input  logic        [1:0][1:0][6:0] i_cache_write_set,
    input  logic        [2:0] i_cache_clear_valid,
    input  logic        [2:0] i_cache_clear_way,
    input  logic        [2:0][6:0] i_cache_clear_set,
    input  logic              i_cache_clear_all,
    output logic              o_cbuf_wb_valid,
    output ecc_loc_t          o_cbuf_wb_loc,
    output ecc_row_t          o_cbuf_wb_row,
    input  logic              i_cbuf_wb_grant,
    output logic              o_fetch_inv_valid,
    output logic              o_fetch_inv_way,
    output logic        [6:0] o_fetch_inv_set,
    input  ecc_loc_t          i_probe_loc,
    output logic              o_probe_hit,
    output ecc_event_t        o_event
);

  localparam int unsigned PTR_W = FTQ_IDX_W + 1;

  // queue to fetch
  logic        [      1:0]            cand_valid;
  logic        [      1:0]            cand_from_t;
  pkt_addr_t   [      1:0]            cand_pkt;
  pkt_attr_t   [      1:0]            cand_attr;
  parcel_idx_t [      1:0]            cand_entry;
  logic        [      1:0]            cand_part;
  logic        [      1:0][PTR_W-1:0] cand_ptr;
  logic        [      1:0]            issue_count;
  logic        [      1:0]            issue_kill;
  logic        [      2:0]            credit;
  logic                               consecutive;
  pkt_addr_t                          lookup_next;
  logic                               t_killed;
  logic        [      1:0]            outside;
  logic        [      1:0]            credit_count;

  // packets landing in L
  logic        [      1:0]            lane_tcm_r;
  pkt_addr_t   [      1:0]            lane_pkt_r;
  logic        [      1:0]            lane_macro;
  logic        [      1:0]            lane_fixed;
  packet_t     [      1:0]            lane_data;
  ecc_row_check_t [   1:0]            lane_check;
  logic        [      1:0][      1:0] lane_beat_valid;
  fault_e      [      1:0][      1:0] lane_beat_fault;
  logic        [      1:0]            lane_defer;

  // aligner to queue
  logic                               oldest_valid;
  logic        [PTR_W-1:0]            oldest_ptr;
  logic        [      1:0][PTR_W-1:0] read_ptr;
  pred_ckpt_t                         read_ckpt;
  logic        [      1:0]            read_pred_valid;
  block_pred_t [      1:0]            read_pred;
  logic                               fill_valid;
  logic        [PTR_W-1:0]            fill_ptr;
  logic        [PTR_W-1:0]            fix_ptr;
  logic        [      1:0]            ring_head;
  logic        [      2:0]            ring_occ;
  logic        [      1:0]            ring_live;
  packet_t     [BUF_PACKETS-1:0]      ring_data;
  logic                               x_free;
  logic                               x_first;
  logic        [      3:0]            cut_beats;
  parcel_idx_t                        cut_start;
  len_code_t                          cut_len_code;
  logic                               cut_next;
  logic        [      3:0]            beat_faulted;
  logic                               ecc_retry;
  logic                               x_refetch;
  logic                               ecc_fault;

  // correction buffer
  ecc_notice_t                        notice;
  pkt_addr_t   [      1:0]            lookup_pkt;
  ecc_loc_t    [      1:0]            lookup_loc;
  logic        [      1:0]            alloc_valid;
  ecc_loc_t    [      1:0]            alloc_loc;
  ecc_row_t    [      1:0]            alloc_row;
  logic        [      1:0]            cbuf_hit;
  ecc_row_t    [      1:0]            cbuf_row;
  logic        [      1:0]            l_cache;
  logic                               tcm_held;
  logic                               hand_on;

  // fetch target queue
  gsi_ftq u_ftq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_fix_valid       (o_fix_valid),
      .i_fix_ptr         (fix_ptr),
      .i_t_valid         (i_t_valid),
      .i_t_loaded        (i_t_loaded),
      .i_t_block         (i_t_block),
      .i_t_kill          (i_t_kill),
      .o_t_ready         (o_t_ready),
      .i_pred_valid      (i_pred_valid),
      .i_pred            (i_pred),
      .o_cand_valid      (cand_valid),
      .o_cand_from_t     (cand_from_t),
      .o_cand_pkt        (cand_pkt),
      .o_cand_attr       (cand_attr),
      .o_cand_entry      (cand_entry),
      .o_cand_part       (cand_part),
      .o_cand_ptr        (cand_ptr),
      .o_cand_consecutive(consecutive),
      .o_lookup_next     (lookup_next),
      .o_t_killed        (t_killed),
      .i_issue_count     (issue_count),
      .i_oldest_valid    (oldest_valid),
      .i_oldest_ptr      (oldest_ptr),
      .i_read_ptr        (read_ptr),
      .o_read_ckpt       (read_ckpt),
      .o_read_pred_valid (read_pred_valid),
      .o_read_pred       (read_pred),
      .o_fill_valid      (fill_valid),
      .o_fill_ptr        (fill_ptr),
      .o_front_valid     (o_front_valid),
      .o_front_ckpt      (o_front_ckpt)
  );

  // fetch issue
  assign outside[0] = !cand_attr[0].in_tcm;
  assign outside[1] = !cand_attr[1].in_tcm;

  // No TCM packet is read while the TCM is being initialized. A pair that enters the TCM goes
  // without its second packet.
  assign tcm_held = i_tcm_init_busy && cand_attr[0].in_tcm;

  always_comb begin
    credit_count = 2'd0;
    if (cand_valid[0] && (credit != 3'd0) && !i_hold && !tcm_held) begin
      credit_count = (cand_valid[1] && consecutive && (credit >= 3'd2) &&
                      !(i_tcm_init_busy && cand_attr[1].in_tcm)) ? 2'd2 : 2'd1;
    end
  end

  // No cache packet is read while a miss waits for a fill buffer. A cache packet followed by a TCM
  // packet goes alone because the TCM read starts at the first packet.
  if (XIP_EN) begin : g_xip_issue
    always_comb begin
      issue_count = credit_count;
      if (outside[0] && !i_xip_ok) begin
        issue_count = 2'd0;
      end else if ((credit_count == 2'd2) &&
                   ((outside[1] && !i_xip_ok) || (outside[0] && !outside[1]))) begin
        issue_count = 2'd1;
      end
    end

    assign o_xip_lookup[0] = (issue_count != 2'd0) && outside[0];
    assign o_xip_lookup[1] = (issue_count == 2'd2) && outside[1];
  end else begin : g_no_xip_issue
    assign issue_count  = credit_count;
    assign o_xip_lookup = 2'b00;
  end

  assign o_xip_pkt   = cand_pkt[0];
  assign o_xip_next  = lookup_next;
  assign o_xip_attr  = cand_attr;
  assign o_xip_entry = cand_entry;

  // packets that are dropped when they land, so their misses are not kept waiting
  assign o_xip_restart = i_flush || o_fix_valid;
  assign o_xip_drop    = {2{o_xip_restart}} | issue_kill;

  // Without the external path, packets outside the TCM are not read and land with a region fault.
  // A pair that leaves the TCM is still issued together, so a bundle that straddles the TCM end
  // meets its fault on time.
  assign o_tcm_en   = (issue_count != 2'd0) && cand_attr[0].in_tcm;
  assign o_tcm_pkt  = cand_pkt[0];
  // The second packet is named without waiting for the first one's enable, which a wake makes
  // late. The TCM reads it only when o_tcm_en is high as well.
  assign o_tcm_two  = cand_valid[1] && consecutive && (credit >= 3'd2) && cand_attr[1].in_tcm;

  // The T block is read before its kill is known, so a killed one is dropped when it lands.
  assign issue_kill = cand_from_t & {2{t_killed}};

  // TCM, cache or correction-buffer data in L
  assign lookup_pkt[0] = cand_pkt[0];
  assign lookup_pkt[1] = lookup_next;

  always_ff @(posedge i_clk) begin
    lane_tcm_r[0] <= !outside[0];
    lane_tcm_r[1] <= !outside[1];
    lane_pkt_r    <= lookup_pkt;
  end

  // A row held in the correction buffer replaces the macro's read. The three data selects come
  // from flops of A and the buffer's registered compare, so the lane stays one AND-OR deep.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_macro[lane] = lane_tcm_r[lane] || (XIP_EN && i_l_macro[lane]);
      lane_fixed[lane] = cbuf_hit[lane] && lane_macro[lane];
      l_cache[lane]    = !lane_tcm_r[lane];
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_data[lane]  = ({PACKET_BITS{lane_tcm_r[lane] && !lane_fixed[lane]}} & i_tcm_data[lane]) |
                         ({PACKET_BITS{lane_fixed[lane]}} & cbuf_row[lane].data);
      lane_check[lane] = ({ECC_ROW_CHECK_W{lane_tcm_r[lane] && !lane_fixed[lane]}} &
                          i_tcm_check[lane]) |
                         ({ECC_ROW_CHECK_W{lane_fixed[lane]}} & cbuf_row[lane].check);
      lane_beat_valid[lane] = 2'b11;
      lane_defer[lane]      = 1'b0;
      lane_beat_fault[lane] = {FAULT_NONE, FAULT_NONE};
      if (!lane_tcm_r[lane]) begin
        if (XIP_EN) begin
          lane_data[lane]       = lane_data[lane] |
                                  ({PACKET_BITS{!lane_fixed[lane]}} & i_xip_data[lane]);
          lane_check[lane]      = lane_check[lane] |
                                  ({ECC_ROW_CHECK_W{!lane_fixed[lane]}} & i_l_check[lane]);
          lane_beat_valid[lane] = i_xip_beat_valid[lane];
          lane_beat_fault[lane] = i_xip_beat_fault[lane];
          lane_defer[lane]      = i_xip_defer[lane];
        end else begin
          lane_beat_fault[lane] = {FAULT_REGION, FAULT_REGION};
        end
      end
    end
  end

  // fetch buffer, aligner and predecode
  gsi_aligner #(
      .DECOMP_EN(DECOMP_EN)
  ) u_aligner (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_req_count      (issue_count),
      .i_req_pkt        (cand_pkt),
      .i_req_attr       (cand_attr),
      .i_req_entry      (cand_entry),
      .i_req_part       (cand_part),
      .i_req_ptr        (cand_ptr),
      .i_req_kill       (issue_kill),
      .o_credit         (credit),
      .i_cut_hold       (i_cut_hold),
      .i_l_data         (lane_data),
      .i_l_beat_valid   (lane_beat_valid),
      .i_l_beat_fault   (lane_beat_fault),
      .i_l_id           (i_xip_id),
      .i_l_defer        (lane_defer),
      .i_defer_done     (i_defer_done),
      .i_defer_id       (i_defer_id),
      .i_fwd_data       (i_fwd_data),
      .i_fwd_valid      (i_fwd_valid),
      .i_fwd_fault      (i_fwd_fault),
      .o_read_ptr       (read_ptr),
      .i_read_ckpt      (read_ckpt),
      .i_read_pred_valid(read_pred_valid),
      .i_read_pred      (read_pred),
      .i_fill_valid     (fill_valid),
      .i_fill_ptr       (fill_ptr),
      .i_pred           (i_pred),
      .o_oldest_valid   (oldest_valid),
      .o_oldest_ptr     (oldest_ptr),
      .o_fix_valid      (o_fix_valid),
      .o_fix            (o_fix),
      .o_fix_ptr        (fix_ptr),
      .o_btb_inval_valid(o_btb_inval_valid),
      .o_btb_inval_pkt  (o_btb_inval_pkt),
      .o_btb_inval_way  (o_btb_inval_way),
      .o_raw_valid      (o_raw_valid),
      .o_raw            (o_raw),
      .o_raw_seq_next   (o_raw_seq_next),
      .i_raw_ready      (i_raw_ready),
      .i_lpred          (i_lpred),
      .i_lbuf_en        (i_lbuf_en),
      .o_x_held         (o_x_held),
      .o_x_corrected    (o_x_corrected),
      .o_x_wait_parked  (o_x_wait_parked),
      .o_head           (ring_head),
      .o_occ            (ring_occ),
      .o_live           (ring_live),
      .o_slot_data      (ring_data),
      .o_x_free         (x_free),
      .o_x_first        (x_first),
      .o_cut_beats      (cut_beats),
      .o_cut_start      (cut_start),
      .o_cut_len_code   (cut_len_code),
      .o_cut_next       (cut_next),
      .o_beat_faulted   (beat_faulted),
      .o_x_refetch      (x_refetch),
      .i_ecc_retry      (ecc_retry),
      .i_ecc_fault      (ecc_fault)
  );

  // row writes and line clears of other units, for the checks and the correction buffer
  assign notice.tcm_valid   = i_tcm_write_valid;
  assign notice.tcm_loc     = i_tcm_write_loc;
  assign notice.tcm_init    = i_tcm_init_busy;
  assign notice.cache_en    = i_cache_write_en;
  assign notice.cache_set   = i_cache_write_set;
  assign notice.clear_valid = i_cache_clear_valid;
  assign notice.clear_way   = i_cache_clear_way;
  assign notice.clear_set   = i_cache_clear_set;
  assign notice.clear_all   = i_cache_clear_all;

  // ECC checks of the words a bundle uses
  assign hand_on = o_raw_valid && i_raw_ready;

  gsi_fetch_ecc #(
      .TCM_BANK_BYTES(TCM_BANK_BYTES)
  ) u_ecc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (i_flush),
      .i_check            (i_ecc_check),
      .i_a_pkt            (lookup_pkt),
      .i_a_cache          (outside),
      .o_a_loc            (lookup_loc),
      .i_l_data           (lane_data),
      .i_l_check          (lane_check),
      .i_l_macro          (lane_macro),
      .i_l_cache          (l_cache),
      .i_l_way            (i_l_way),
      .i_l_pkt            (lane_pkt_r),
      .i_head             (ring_head),
      .i_occ              (ring_occ),
      .i_live             (ring_live),
      .i_slot_data        (ring_data),
      .i_x_free           (x_free),
      .i_cut_beats        (cut_beats),
      .i_cut_start        (cut_start),
      .i_cut_len_code     (cut_len_code),
      .i_cut_next         (cut_next),
      .i_beat_faulted     (beat_faulted),
      .i_x_first          (x_first),
      .i_x_refetch        (x_refetch),
      .i_x_pc             (o_raw.pc),
      .i_hand_on          (hand_on),
      .o_retry            (ecc_retry),
      .o_fault            (ecc_fault),
      .o_alloc_valid      (alloc_valid),
      .o_alloc_loc        (alloc_loc),
      .o_alloc_row        (alloc_row),
      .o_inv_valid        (o_fetch_inv_valid),
      .o_inv_way          (o_fetch_inv_way),
      .o_inv_set          (o_fetch_inv_set),
      .i_notice           (notice),
      .o_event            (o_event)
  );

  // correction buffer
  gsi_correction_buffer u_cbuf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_loc        (alloc_loc),
      .i_alloc_row        (alloc_row),
      .i_lookup_valid     (cand_valid),
      .i_lookup_loc       (lookup_loc),
      .i_l_way            (i_l_way),
      .o_l_hit            (cbuf_hit),
      .o_l_row            (cbuf_row),
      .i_hold             (i_hold),
      .o_wb_valid         (o_cbuf_wb_valid),
      .o_wb_loc           (o_cbuf_wb_loc),
      .o_wb_row           (o_cbuf_wb_row),
      .i_wb_grant         (i_cbuf_wb_grant),
      .i_notice           (notice),
      .i_probe_loc        (i_probe_loc),
      .o_probe_hit        (o_probe_hit)
  );

  logic unused_params;
  assign unused_params = ^{TCM_BANK_BYTES, TCM_BASE};

  // assertions
`ifndef SYNTHESIS
  a_no_read_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> (issue_count == 2'd0));
  a_cache_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_xip_lookup != 2'b00) |-> i_xip_ok);

  // Row versions. Every row write or line clear moves the version of its row, and the TCM
  // initialization and a clear of all lines move an epoch of the whole array. Each packet carries
  // the version its row had in A, or that of the entry it was read from, through L, the fetch
  // buffer and X. An entry must be made, and written back, only with the current version of its
  // row.
  localparam int unsigned LOC_W = $bits(ecc_loc_t);

  typedef logic [31:0] version_t;
  typedef logic [15:0] count_t;

  count_t                     tcm_epoch_r;
  count_t                     cache_epoch_r;
  count_t                     row_count_r     [2**LOC_W];
  version_t                   entry_version_r [2**LOC_W];
  version_t [1:0][1:0]        a_version_r;
  ecc_loc_t [1:0]             l_loc_r;
  ecc_loc_t [1:0]             l_loc;
  version_t [1:0]             l_version;
  version_t [BUF_PACKETS-1:0] slot_version_r;
  version_t [1:0]             cut_version;
  version_t [1:0]             x_version_r;
  logic     [1:0]             alloc_fresh;
  version_t [1:0]             alloc_row_version;
  version_t                   wb_row_version;
  version_t                   wb_entry_version;

  function automatic version_t row_version(ecc_loc_t loc);
    return {loc.cache ? cache_epoch_r : tcm_epoch_r, row_count_r[loc]};
  endfunction

  function automatic ecc_loc_t cache_loc(logic way, logic half, logic [6:0] set);
    ecc_loc_t loc;
    loc = '0;
    loc.cache = 1'b1;
    loc.unit = way;
    loc.half = half;
    loc.row[6:0] = set;
    return loc;
  endfunction

  function automatic logic row_hit(ecc_loc_t loc);
    return ecc_row_written(loc, notice);
  endfunction

  // versions of the rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tcm_epoch_r   <= '0;
      cache_epoch_r <= '0;
      for (int row = 0; row < 2 ** LOC_W; row++) row_count_r[row] <= '0;
    end else begin
      if (i_tcm_init_busy) tcm_epoch_r <= tcm_epoch_r + 1'b1;
      if (i_cache_clear_all) cache_epoch_r <= cache_epoch_r + 1'b1;
      if (i_tcm_write_valid) row_count_r[i_tcm_write_loc] <= row_count_r[i_tcm_write_loc] + 1'b1;
      for (int way = 0; way < 2; way++) begin
        for (int half = 0; half < 2; half++) begin
          if (i_cache_write_en[way][half]) begin
            row_count_r[cache_loc(1'(way), 1'(half), i_cache_write_set[way][half])] <=
                row_count_r[cache_loc(1'(way), 1'(half), i_cache_write_set[way][half])] + 1'b1;
          end
        end
      end
      for (int port = 0; port < 3; port++) begin
        for (int half = 0; half < 2; half++) begin
          if (i_cache_clear_valid[port]) begin
            row_count_r[cache_loc(i_cache_clear_way[port], 1'(half), i_cache_clear_set[port])] <=
                row_count_r[cache_loc(i_cache_clear_way[port], 1'(half), i_cache_clear_set[port])] +
                1'b1;
          end
        end
      end
    end
  end

  // versions beside the packets
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      l_loc_r[lane] <= lookup_loc[lane];
      for (int way = 0; way < 2; way++) begin
        ecc_loc_t loc;
        loc = lookup_loc[lane];
        if (loc.cache) loc.unit = 1'(way);
        a_version_r[lane][way] <= row_version(loc);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      l_loc[lane] = l_loc_r[lane];
      if (l_cache[lane]) l_loc[lane].unit = i_l_way[lane];
      l_version[lane] = lane_fixed[lane] ? entry_version_r[l_loc[lane]] :
                                           a_version_r[lane][l_cache[lane] && i_l_way[lane]];
    end
    for (int packet = 0; packet < 2; packet++) begin
      cut_version[packet] = slot_version_r[ring_head+2'(packet)];
      for (int lane = 0; lane < 2; lane++) begin
        if ((lane < int'(ring_live)) && (ring_occ[1:0] + 2'(lane) == 2'(packet))) begin
          cut_version[packet] = l_version[lane];
        end
      end
      alloc_fresh[packet] = alloc_valid[packet] && !row_hit(alloc_loc[packet]);
      alloc_row_version[packet] = row_version(alloc_loc[packet]);
    end
    wb_row_version   = row_version(o_cbuf_wb_loc);
    wb_entry_version = entry_version_r[o_cbuf_wb_loc];
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lane < int'(ring_live)) slot_version_r[ring_head+ring_occ[1:0]+2'(lane)] <= l_version[lane];
    end
    if (x_free) x_version_r <= cut_version;
    for (int packet = 0; packet < 2; packet++) begin
      if (alloc_fresh[packet]) entry_version_r[alloc_loc[packet]] <= x_version_r[packet];
    end
  end

  // The versions are compared as signals, because a function in a property would read the arrays
  // after the clock edge.
  for (genvar packet = 0; packet < 2; packet++) begin : g_version
    a_entry_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_fresh[packet] |-> (x_version_r[packet] == alloc_row_version[packet]));
  end

  a_writeback_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cbuf_wb_valid |-> (wb_entry_version == wb_row_version));
`endif

endmodule
