// Row versions on the fetch side: no correction-buffer entry and no write-back carries a row older
// than the last write of that row
module ecc_version
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
#(
    localparam int unsigned TCM_BANK_BYTES = 64,
    localparam int unsigned VERSION_W      = 2
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_start,
    input logic                     i_flush,
    input logic                     i_fix,
    input logic                     i_check,
    input logic                     i_hold,
    // fetch in A and data in L
    input logic           [1:0]     i_lookup_valid,
    input logic           [1:0]     i_issue_count,
    input pkt_addr_t      [1:0]     i_a_pkt,
    input logic           [1:0]     i_a_cache,
    input logic           [1:0]     i_l_macro,
    input logic           [1:0]     i_l_way,
    input packet_t        [1:0]     i_l_data,
    input ecc_row_check_t [1:0]     i_l_check,
    // fetch buffer and X
    input logic                     i_cut,
    input logic                     i_head_beat,
    input logic           [1:0]     i_head_parcel,
    input len_code_t                i_len_code,
    input logic                     i_next_follows,
    input logic           [1:0]     i_end_beat,
    input logic                     i_end_at_edge,
    input logic           [1:0]     i_drop,
    input logic           [3:0]     i_beat_faulted,
    input logic                     i_raw_ready,
    input logic                     i_x_refetch,
    input pc_t                      i_x_pc,
    // other units' writes and clears, and the write-back grant
    input logic                     i_tcm_write_valid,
    input ecc_loc_t                 i_tcm_write_loc,
    input logic                     i_tcm_init,
    input logic           [1:0][1:0]      i_cache_write_en,
    input logic           [1:0][1:0][6:0] i_cache_write_set,
    input logic           [2:0]           i_cache_clear_valid,
    input logic           [2:0]           i_cache_clear_way,
    input logic           [2:0][6:0]      i_cache_clear_set,
    input logic                           i_cache_clear_all,
    input logic                           i_wb_grant
);

  localparam int unsigned ROWS = 16;

  typedef logic [VERSION_W-1:0] version_t;
  typedef logic [$clog2(ROWS)-1:0] row_idx_t;
  typedef logic [1:0] slot_idx_t;

  // fetch side and correction buffer, wired as the fetch unit wires them
  ecc_loc_t   [1:0] a_loc;
  logic             retry;
  logic             fault;
  logic       [1:0] alloc_valid;
  ecc_loc_t   [1:0] alloc_loc;
  ecc_row_t   [1:0] alloc_row;
  logic             inv_valid;
  logic             inv_way;
  logic       [6:0] inv_set;
  ecc_event_t       ecc_event;
  logic       [1:0] l_hit;
  ecc_row_t   [1:0] l_row;
  logic             wb_valid;
  ecc_loc_t         wb_loc;
  ecc_row_t         wb_row;
  logic             probe_hit;
  ecc_notice_t      notice;

  always_comb begin
    notice.tcm_valid   = i_tcm_write_valid;
    notice.tcm_loc     = i_tcm_write_loc;
    notice.tcm_init    = i_tcm_init;
    notice.cache_en    = i_cache_write_en;
    notice.cache_set   = i_cache_write_set;
    notice.clear_valid = i_cache_clear_valid;
    notice.clear_way   = i_cache_clear_way;
    notice.clear_set   = i_cache_clear_set;
    notice.clear_all   = i_cache_clear_all;
  end

  // fetch buffer and X register as the aligner keeps them
  slot_idx_t                   head_r;
  logic      [2:0]             occ_r;
  logic      [1:0]             live_r;
  packet_t   [BUF_PACKETS-1:0] slot_data_r;
  logic                        raw_valid_r;
  logic                        x_first_r;
  logic                        x_free;
  logic                        x_first;
  logic      [3:0]             cut_beats;
  logic                        cut_next;
  logic                        cut;
  logic                        hand_on;

  // packets in L
  logic      [1:0]             l_cache_r;
  pkt_addr_t [1:0]             l_pkt_r;
  logic      [1:0]             l_tcm;
  logic      [1:0]             l_macro;
  logic      [1:0]             l_fixed;
  packet_t   [1:0]             l_data;
  ecc_row_check_t [1:0]        l_check;

  gsi_fetch_ecc #(
      .TCM_BANK_BYTES(TCM_BANK_BYTES)
  ) u_ecc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (i_flush),
      .i_check            (i_check),
      .i_a_pkt            (i_a_pkt),
      .i_a_cache          (i_a_cache),
      .o_a_loc            (a_loc),
      .i_l_data           (l_data),
      .i_l_check          (l_check),
      .i_l_macro          (l_macro),
      .i_l_cache          (l_cache_r),
      .i_l_way            (i_l_way),
      .i_l_pkt            (l_pkt_r),
      .i_head             (head_r),
      .i_occ              (occ_r),
      .i_live             (live_r),
      .i_slot_data        (slot_data_r),
      .i_x_free           (x_free),
      .i_cut_beats        (cut_beats),
      .i_cut_start        ({i_head_beat, i_head_parcel}),
      .i_cut_len_code     (i_len_code),
      .i_cut_next         (cut_next),
      .i_beat_faulted     (i_beat_faulted),
      .i_x_first          (x_first),
      .i_x_refetch        (i_x_refetch),
      .i_x_pc             (i_x_pc),
      .i_hand_on          (hand_on),
      .o_retry            (retry),
      .o_fault            (fault),
      .o_alloc_valid      (alloc_valid),
      .o_alloc_loc        (alloc_loc),
      .o_alloc_row        (alloc_row),
      .o_inv_valid        (inv_valid),
      .o_inv_way          (inv_way),
      .o_inv_set          (inv_set),
      .i_notice           (notice),
      .o_event            (ecc_event)
  );

  gsi_correction_buffer u_cbuf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_loc        (alloc_loc),
      .i_alloc_row        (alloc_row),
      .i_lookup_valid     (i_lookup_valid),
      .i_lookup_loc       (a_loc),
      .i_l_way            (i_l_way),
      .o_l_hit            (l_hit),
      .o_l_row            (l_row),
      .i_hold             (i_hold),
      .o_wb_valid         (wb_valid),
      .o_wb_loc           (wb_loc),
      .o_wb_row           (wb_row),
      .i_wb_grant         (i_wb_grant),
      .i_notice           (notice),
      .i_probe_loc        ('0),
      .o_probe_hit        (probe_hit)
  );

  // rows
  // The TCM has two rows a half, and cache lookups use sets 0 and 1, so 16 rows in all.
  function automatic row_idx_t row_of(ecc_loc_t loc);
    return {loc.cache, loc.unit, loc.half, loc.row[0]};
  endfunction

  function automatic logic in_range(ecc_loc_t loc);
    return loc.row[ECC_ROW_W-1:1] == '0;
  endfunction

  function automatic ecc_loc_t lane_loc(pkt_addr_t pkt, logic cache, logic way);
    ecc_loc_t loc;
    loc = '0;
    loc.cache = cache;
    loc.half = pkt[0];
    loc.unit = cache ? way : pkt[2];
    loc.row[0] = pkt[1];
    return loc;
  endfunction

  // other units' writes and clears of a row, written out from the port descriptions
  function automatic logic written(ecc_loc_t loc);
    logic hit;
    hit = 1'b0;
    if (!loc.cache) begin
      hit = i_tcm_init || (i_tcm_write_valid && (i_tcm_write_loc == loc));
    end else begin
      hit = i_cache_clear_all || (i_cache_write_en[loc.unit][loc.half] &&
                                  (i_cache_write_set[loc.unit][loc.half] == loc.row[6:0]));
      for (int port = 0; port < 3; port++) begin
        if (i_cache_clear_valid[port] && (i_cache_clear_way[port] == loc.unit) &&
            (i_cache_clear_set[port] == loc.row[6:0])) begin
          hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // Versions count the writes of each row from a cycle that the solver picks, and are all zero
  // before it. A version that wraps can then hide no old row: the solver can always start the
  // count just before the last write that was missed.
  logic                counting_r;
  version_t [ROWS-1:0] version_r;
  ecc_loc_t [ROWS-1:0] row_loc;
  logic     [ROWS-1:0] row_written;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      row_loc[row] = '0;
      {row_loc[row].cache, row_loc[row].unit, row_loc[row].half, row_loc[row].row[0]} =
          row_idx_t'(row);
      row_written[row] = written(row_loc[row]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (init_r) begin
      counting_r <= 1'b0;
      version_r  <= '0;
    end else begin
      counting_r <= counting_r || i_start;
      for (int row = 0; row < ROWS; row++) begin
        if (counting_r && row_written[row]) version_r[row] <= version_r[row] + 1'b1;
      end
    end
  end

  // the version of the row each correction-buffer entry was made from, kept by row because a row
  // has one entry at most
  version_t [ROWS-1:0] entry_version_r;

  // inputs as fetch and the arrays drive them
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!(i_tcm_write_valid && i_tcm_write_loc.cache));
    assume (!(i_wb_grant && !wb_valid));
    // The two packets of a bundle are consecutive, so the two lanes never enter one row.
    assume (!(&alloc_valid && (alloc_loc[0] == alloc_loc[1])));
    for (int lane = 0; lane < 2; lane++) begin
      if (i_a_cache[lane]) assume (i_a_pkt[lane][7:2] == '0);
      if (lane < int'(i_issue_count)) assume (i_lookup_valid[lane]);
    end
  end

  // fetch in A, data in L
  // A packet that hits an entry takes the entry's row, otherwise the macro's row of the version
  // it had in A. Data and check bits are free, so any word can be clean, correctable or not.
  version_t [1:0][1:0] a_version_r;
  version_t [1:0]      l_version;
  logic     [2:0]      held;

  always_ff @(posedge i_clk) begin
    l_cache_r <= i_a_cache;
    l_pkt_r   <= i_a_pkt;
    for (int lane = 0; lane < 2; lane++) begin
      for (int way = 0; way < 2; way++) begin
        a_version_r[lane][way] <= version_r[row_of(lane_loc(i_a_pkt[lane], i_a_cache[lane],
                                                            1'(way)))];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      l_tcm[lane]     = !l_cache_r[lane];
      l_macro[lane]   = l_tcm[lane] || i_l_macro[lane];
      l_fixed[lane]   = l_hit[lane] && l_macro[lane];
      l_data[lane]    = l_fixed[lane] ? l_row[lane].data : i_l_data[lane];
      l_check[lane]   = l_fixed[lane] ? l_row[lane].check : i_l_check[lane];
      l_version[lane] = l_fixed[lane] ?
          entry_version_r[row_of(lane_loc(l_pkt_r[lane], l_cache_r[lane], i_l_way[lane]))] :
          a_version_r[lane][l_cache_r[lane] ? i_l_way[lane] : 1'b0];
    end
  end

  // fetch buffer
  // Packets land behind the held ones, a cut takes the bundle's packets from the head, and a
  // restart empties the buffer and drops the packets in flight.
  logic       restart;
  logic [1:0] removed;
  logic [1:0] consumed;
  logic       cut_fault;

  assign held     = occ_r + {1'b0, live_r};
  assign restart  = i_flush || i_fix || retry;
  assign x_free   = !raw_valid_r || i_raw_ready;
  assign x_first  = raw_valid_r && x_first_r;
  assign hand_on  = raw_valid_r && i_raw_ready && !retry;

  always_comb begin
    cut_beats = '0;
    for (int beat = 0; beat < 4; beat++) begin
      if ((beat >= int'(i_head_beat)) && (beat <= int'(i_end_beat))) cut_beats[beat] = 1'b1;
    end
  end

  // The packet after the head is held, and the solver says whether it follows the first one.
  assign cut_next  = (held >= 3'd2) && i_next_follows;
  assign cut_fault = (cut_beats & i_beat_faulted) != '0;
  assign cut = i_cut && x_free && !restart && (held != 3'd0) && (i_end_beat >= 2'(i_head_beat)) &&
               ((i_end_beat < 2'd2) || (held >= 3'd2));
  assign consumed = cut_fault ? 2'd0 : (2'(i_end_beat[1]) + 2'(i_end_beat[0] && i_end_at_edge));
  assign removed = cut ? consumed : i_drop;

  always_comb begin
    assume (i_issue_count <= 2'd2);
    assume (3'(i_issue_count) <= 3'd4 - held);
    assume (i_drop <= 2'd2);
    if (!cut) assume (3'(i_drop) <= held);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      occ_r       <= '0;
      live_r      <= '0;
      raw_valid_r <= 1'b0;
      x_first_r   <= 1'b0;
    end else begin
      head_r      <= head_r + slot_idx_t'(removed);
      occ_r       <= restart ? 3'd0 : held - 3'(removed);
      live_r      <= restart ? 2'd0 : i_issue_count;
      raw_valid_r <= cut || (raw_valid_r && !restart && !i_raw_ready);
      x_first_r   <= cut;
    end
  end

  // Versions beside the packets, where the aligner and the ECC ring hold them
  version_t [BUF_PACKETS-1:0] slot_version_r;
  version_t [1:0]             x_version_r;
  logic     [3:0]             x_beats_r;
  logic                       x_next_r;
  version_t [1:0]             cut_version;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lane < int'(live_r)) begin
        slot_data_r[head_r+occ_r[1:0]+slot_idx_t'(lane)]    <= l_data[lane];
        slot_version_r[head_r+occ_r[1:0]+slot_idx_t'(lane)] <= l_version[lane];
      end
    end
  end

  always_comb begin
    for (int packet = 0; packet < 2; packet++) begin
      cut_version[packet] = slot_version_r[head_r+slot_idx_t'(packet)];
      for (int lane = 0; lane < 2; lane++) begin
        if ((lane < int'(live_r)) && (occ_r[1:0] + slot_idx_t'(lane) == slot_idx_t'(packet))) begin
          cut_version[packet] = l_version[lane];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (x_free) begin
      x_version_r <= cut_version;
      x_beats_r   <= cut_beats;
      x_next_r    <= cut_next;
    end
  end

  // An entry made in this cycle carries the version of its packet. A row written in this cycle
  // gets no entry.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (alloc_valid[lane] && !written(alloc_loc[lane])) begin
        entry_version_r[row_of(alloc_loc[lane])] <= x_version_r[lane];
      end
    end
  end

  // properties
  always_comb begin
    if (!init_r && i_rst_n) begin
      // an entry made from a packet whose row is unchanged since its read
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_valid[lane] && !written(alloc_loc[lane])) begin
          assert (x_version_r[lane] == version_r[row_of(alloc_loc[lane])]);
        end
      end

      // every entry of the current version of its row
      for (int slot = 0; slot < 4; slot++) begin
        if (u_cbuf.valid_r[slot]) begin
          assert (in_range(u_cbuf.loc_r[slot]));
          assert (entry_version_r[row_of(u_cbuf.loc_r[slot])] ==
                  version_r[row_of(u_cbuf.loc_r[slot])]);
        end
      end

      // a write-back only with the current version
      if (wb_valid) begin
        assert (entry_version_r[row_of(wb_loc)] == version_r[row_of(wb_loc)]);
      end

      // Packets not marked stale hold the current version of their row, in the fetch buffer and
      // in the first X cycle. These make the properties above inductive.
      for (int slot = 0; slot < BUF_PACKETS; slot++) begin
        if (2'(slot_idx_t'(slot) - head_r) < occ_r) begin
          assert (in_range(u_ecc.ring_r[slot].loc));
          if (!u_ecc.stale_r[slot]) begin
            assert (slot_version_r[slot] == version_r[row_of(u_ecc.ring_r[slot].loc)]);
          end
        end
      end
      // A packet past the cut that was held at the cut counts as well, because a corrected
      // length can enter its row.
      if (x_first) begin
        for (int packet = 0; packet < 2; packet++) begin
          if ((x_beats_r[2*packet+:2] != '0) || ((packet == 1) && x_next_r)) begin
            assert (in_range(u_ecc.x_loc_r[packet]));
            if (!u_ecc.x_stale_r[packet]) begin
              assert (x_version_r[packet] == version_r[row_of(u_ecc.x_loc_r[packet])]);
            end
          end
        end
      end
    end
  end

  logic unused;
  assign unused = ^{fault, alloc_row, inv_valid, inv_way, inv_set, ecc_event, wb_row, probe_hit};

endmodule
