// ECC checks on the fetch path
//
// The syndromes of the packets arriving in L are registered into a ring that runs beside the
// aligner's four slots, and every row write or line clear reported by the arrays marks the packets
// it meets as stale. When a bundle is cut, the flags of its words are registered beside the X
// register, taken from the ring or from the lanes landing in that cycle, so the first X cycle
// judges it from a few gates: a correctable or stale error retries the bundle and enters its rows
// into the correction buffer, an uncorrectable TCM word faults it, and an uncorrectable cache line
// is invalidated and the bundle retried. The rows entered follow the header's length after
// correction, which is also worked out at the cut.
module gsi_fetch_ecc
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
#(
    parameter int unsigned TCM_BANK_BYTES = 65536
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    input  logic                                 i_check,
    // correction-buffer lookup in A
    input  pkt_addr_t      [BLOCK_PACKETS-1:0]   i_a_pkt,
    input  logic           [BLOCK_PACKETS-1:0]   i_a_cache,
    output ecc_loc_t       [BLOCK_PACKETS-1:0]   o_a_loc,
    // packets in L
    input  packet_t        [BLOCK_PACKETS-1:0]   i_l_data,
    input  ecc_row_check_t [BLOCK_PACKETS-1:0]   i_l_check,
    input  logic           [BLOCK_PACKETS-1:0]   i_l_macro,
    input  logic           [BLOCK_PACKETS-1:0]   i_l_cache,
    input  logic           [BLOCK_PACKETS-1:0]   i_l_way,
    input  pkt_addr_t      [BLOCK_PACKETS-1:0]   i_l_pkt,
    // aligner ring and cut
    input  logic           [              1:0]   i_head,
    input  logic           [              2:0]   i_occ,
    input  logic           [              1:0]   i_live,
    input  packet_t        [  BUF_PACKETS-1:0]   i_slot_data,
    input  logic                                 i_x_free,
    input  logic           [              3:0]   i_cut_beats,
    input  parcel_idx_t                          i_cut_start,
    input  len_code_t                            i_cut_len_code,
    input  logic                                 i_cut_next,
    input  logic           [              3:0]   i_beat_faulted,
    // bundle in X
    input  logic                                 i_x_first,
    input  logic                                 i_x_refetch,
    input  pc_t                                  i_x_pc,
    input  logic                                 i_hand_on,
    output logic                                 o_retry,
    output logic                                 o_fault,
    // correction buffer entries
    output logic           [BLOCK_PACKETS-1:0]   o_alloc_valid,
    output ecc_loc_t       [BLOCK_PACKETS-1:0]   o_alloc_loc,
    output ecc_row_t       [BLOCK_PACKETS-1:0]   o_alloc_row,
    // uncorrectable cache line
    output logic                                 o_inv_valid,
    output logic                                 o_inv_way,
    output logic           [              6:0]   o_inv_set,
    // row writes and line clears
    input  ecc_notice_t                          i_notice,
    output ecc_event_t                           o_event
);

  localparam int unsigned BANK_BIT = $clog2(TCM_BANK_BYTES);
  localparam int unsigned TCM_ROW_W = BANK_BIT - 5;

  typedef logic [1:0] slot_idx_t;

  // what the ring keeps of a packet
  typedef struct packed {
    logic [1:0][7:0] syndrome;
    logic [1:0]      ce;
    logic [1:0]      ue;
    ecc_row_check_t  check;
    logic            cache;
    ecc_loc_t        loc;
  } ring_entry_t;

  function automatic ecc_loc_t packet_loc(pkt_addr_t pkt, logic cache, logic way);
    ecc_loc_t loc;
    loc = '0;
    loc.cache = cache;
    loc.half  = pkt[0];
    if (cache) begin
      loc.unit     = way;
      loc.row[6:0] = pkt[7:1];
    end else begin
      loc.unit = pkt[TCM_ROW_W+1];
      loc.row[TCM_ROW_W-1:0] = pkt[TCM_ROW_W:1];
    end
    return loc;
  endfunction

  ecc_notice_t                     notice_r;

  // syndromes in L
  ring_entry_t [BLOCK_PACKETS-1:0] lane_entry;
  logic        [BLOCK_PACKETS-1:0] lane_stale;

  // ring beside the aligner's slots
  ring_entry_t [  BUF_PACKETS-1:0] ring_r;
  logic        [  BUF_PACKETS-1:0] stale_r;

  // packets of the bundle as the ring holds them after the cut
  ring_entry_t [BLOCK_PACKETS-1:0] cut_entry;
  logic        [BLOCK_PACKETS-1:0] cut_stale;
  logic        [BLOCK_PACKETS-1:0] cut_line_match;
  logic                            line_way;
  logic        [              6:0] line_set;

  // words of the bundle by its corrected length
  logic        [              7:0]      head_syndrome;
  logic        [   LEN_CODE_W-1:0]      code_flip;
  logic        [   LEN_CODE_W-1:0][3:0] flip_beats;
  logic        [              3:0]      fixed_beats;
  logic        [              3:0]      entry_used;

  // bundle in X
  slot_idx_t                       x_slot_r;
  logic        [              3:0] x_used_r;
  logic        [              3:0] x_entry_used_r;
  logic                            x_next_r;
  logic                            x_head_beat_r;
  logic                            x_fault_r;
  logic        [              3:0] used;
  logic        [              3:0] x_ce_r;
  logic        [              3:0] x_ue_r;
  logic        [BLOCK_PACKETS-1:0] x_stale_r;
  logic        [BLOCK_PACKETS-1:0] x_cache_r;
  ecc_loc_t    [BLOCK_PACKETS-1:0] x_loc_r;
  logic        [BLOCK_PACKETS-1:0] x_line_match_r;

  // words of the bundle, by window beat
  logic        [              3:0] beat_ce;
  logic        [              3:0] beat_ue;
  logic        [              3:0] beat_stale;
  ecc_loc_t    [              3:0] beat_loc;
  logic        [              1:0] head_beat;
  logic                            head_ue;
  logic                            retry_ce;
  logic                            any_ue;
  logic        [              1:0] ue_beat;
  logic                            ue_packet;
  logic                            pc_match;
  logic        [              3:0] entry_ce;
  logic        [BLOCK_PACKETS-1:0] row_ce;
  logic                            ue_take;
  logic                            ue_cache;
  logic                            ue_again;
  logic                            decide;
  logic                            cache_retry;
  logic                            fault_first;

  // second uncorrectable error of one cache line on one bundle
  logic                            ue_seen_r;
  pc_t                             ue_pc_r;
  logic                            ue_way_r;
  logic        [              6:0] ue_set_r;

  logic        [ ECC_CE_W-1:0]     ce_words;
  ecc_event_t                      event_nxt;

  logic unused_occ;
  assign unused_occ = i_occ[2];

  // The way of a cache packet is not known in A, so its lookup leaves the way at zero and the
  // buffer matches it in L.
  always_comb begin
    for (int lane = 0; lane < BLOCK_PACKETS; lane++) begin
      o_a_loc[lane] = packet_loc(i_a_pkt[lane], i_a_cache[lane], 1'b0);
    end
  end

  // A line can be cleared in the A cycle of its read, so the lanes in L also check the notices of
  // the cycle before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_r <= '0;
    end else begin
      notice_r <= i_notice;
    end
  end

  // syndromes of the lanes
  always_comb begin
    for (int lane = 0; lane < BLOCK_PACKETS; lane++) begin
      lane_entry[lane]       = '0;
      lane_entry[lane].check = i_l_check[lane];
      lane_entry[lane].cache = i_l_cache[lane];
      lane_entry[lane].loc   = packet_loc(i_l_pkt[lane], i_l_cache[lane], i_l_way[lane]);
      if (i_check && i_l_macro[lane]) begin
        for (int word = 0; word < 2; word++) begin
          lane_entry[lane].syndrome[word] = ecc_syndrome(
              i_l_data[lane][64*word+:64], i_l_check[lane][8*word+:8]);
          {lane_entry[lane].ce[word], lane_entry[lane].ue[word]} =
              ecc_classify(lane_entry[lane].syndrome[word]);
        end
      end
      lane_stale[lane] = ecc_row_written(lane_entry[lane].loc, i_notice) ||
                         ecc_row_written(lane_entry[lane].loc, notice_r);
    end
  end

  // ring, loaded where the aligner lands its packets
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < BUF_PACKETS; slot++) begin
      if (ecc_row_written(ring_r[slot].loc, i_notice)) stale_r[slot] <= 1'b1;
    end
    for (int lane = 0; lane < BLOCK_PACKETS; lane++) begin
      if (lane < int'(i_live)) begin
        ring_r[i_head+i_occ[1:0]+slot_idx_t'(lane)]  <= lane_entry[lane];
        stale_r[i_head+i_occ[1:0]+slot_idx_t'(lane)] <= lane_stale[lane];
      end
    end
  end

  // Words at or after the first faulted beat are not looked at, because the bundle delivers that
  // fault and a faulted header leaves the length unknown.
  always_comb begin
    used = i_cut_beats;
    for (int beat = 0; beat < 4; beat++) begin
      if (i_cut_beats[beat] && i_beat_faulted[beat]) begin
        used = used & ~(4'b1111 << beat);
      end
    end
  end

  // A packet of the cut bundle is in the ring already or lands from its lane at the cut edge, at
  // the slot the ring loop above writes. The ring value after that edge is rebuilt here.
  always_comb begin
    for (int packet = 0; packet < BLOCK_PACKETS; packet++) begin
      cut_entry[packet] = ring_r[i_head+slot_idx_t'(packet)];
      cut_stale[packet] = stale_r[i_head+slot_idx_t'(packet)] ||
                          ecc_row_written(ring_r[i_head+slot_idx_t'(packet)].loc, i_notice);
      for (int lane = 0; lane < BLOCK_PACKETS; lane++) begin
        if ((lane < int'(i_live)) && (i_occ[1:0] + slot_idx_t'(lane) == slot_idx_t'(packet))) begin
          cut_entry[packet] = lane_entry[lane];
          cut_stale[packet] = lane_stale[lane];
        end
      end
    end
  end

  // The line of the last invalidate, as it stands after the cut edge
  assign line_way = o_inv_valid ? o_inv_way : ue_way_r;
  assign line_set = o_inv_valid ? o_inv_set : ue_set_r;

  always_comb begin
    for (int packet = 0; packet < BLOCK_PACKETS; packet++) begin
      cut_line_match[packet] = (line_way == cut_entry[packet].loc.unit) &&
                               (line_set == cut_entry[packet].loc.row[6:0]);
    end
  end

  // A single flipped data bit of the header's length code is found by comparing the header
  // word's syndrome with the columns of those six bits. Each flip's beats come from the code as
  // read, so the syndrome only picks one of seven masks and the path into X stays short.
  assign head_syndrome = cut_entry[0].syndrome[i_cut_start[2]];

  always_comb begin
    code_flip = '0;
    for (int parcel = 0; parcel < 4; parcel++) begin
      if (i_cut_start[1:0] == 2'(parcel)) begin
        for (int code_bit = 0; code_bit < LEN_CODE_W; code_bit++) begin
          code_flip[code_bit] = head_syndrome == ECC_COLUMNS[PARCEL_BITS*parcel+code_bit];
        end
      end
    end
    for (int code_bit = 0; code_bit < LEN_CODE_W; code_bit++) begin
      flip_beats[code_bit] = stop_beats(
          i_cut_start[2], code_stop(i_cut_start, i_cut_len_code ^ len_code_t'(1 << code_bit)));
    end
  end

  // A corrected length that runs past the cut reaches the next packet, whose row is entered only
  // when that packet is held and follows the first one. Otherwise its slot can hold an older
  // version or a packet of another path.
  always_comb begin
    fixed_beats = (code_flip == '0) ? i_cut_beats : '0;
    for (int code_bit = 0; code_bit < LEN_CODE_W; code_bit++) begin
      fixed_beats = fixed_beats | (flip_beats[code_bit] & {4{code_flip[code_bit]}});
    end
    fixed_beats = fixed_beats & {{2{i_cut_next}}, 2'b11};
    entry_used  = fixed_beats;
    for (int beat = 0; beat < 4; beat++) begin
      if (fixed_beats[beat] && i_beat_faulted[beat]) begin
        entry_used = entry_used & ~(4'b1111 << beat);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_x_free) begin
      x_slot_r       <= i_head;
      x_used_r       <= used;
      x_entry_used_r <= entry_used;
      x_next_r       <= i_cut_next;
      x_head_beat_r  <= i_cut_start[2];
      for (int packet = 0; packet < BLOCK_PACKETS; packet++) begin
        x_ce_r[2*packet+:2]    <= cut_entry[packet].ce;
        x_ue_r[2*packet+:2]    <= cut_entry[packet].ue;
        x_stale_r[packet]      <= cut_stale[packet];
        x_cache_r[packet]      <= cut_entry[packet].cache;
        x_loc_r[packet]        <= cut_entry[packet].loc;
        x_line_match_r[packet] <= cut_line_match[packet];
      end
    end
  end

  // the bundle's words, from registers only
  // A false hit cut from the wrong bytes is fetched again, and the words of its second packet came
  // from another packet, so they are not looked at. Its first packet holds its own bytes.
  always_comb begin
    for (int beat = 0; beat < 4; beat++) begin
      beat_ce[beat]    = x_ce_r[beat] && x_used_r[beat] && !(i_x_refetch && (beat >= 2));
      beat_ue[beat]    = x_ue_r[beat] && x_used_r[beat] && !(i_x_refetch && (beat >= 2));
      beat_stale[beat] = x_stale_r[beat>>1];
      beat_loc[beat]   = x_loc_r[beat>>1];
    end
  end

  assign head_beat = {1'b0, x_head_beat_r};
  assign head_ue   = beat_ue[head_beat] && !beat_stale[head_beat];
  assign retry_ce  = |((beat_ce | beat_ue) & beat_stale) || |(beat_ce & ~beat_stale);
  assign any_ue    = |(beat_ue & ~beat_stale);

  // The header's word is the first one used, so the lowest word with an error is the header's
  // whenever that one has it.
  always_comb begin
    ue_beat = 2'd0;
    for (int beat = 3; beat >= 0; beat--) begin
      if (beat_ue[beat] && !beat_stale[beat]) ue_beat = 2'(beat);
    end
  end

  // A header with an uncorrectable error comes first, because the words it seems to use are not
  // known. Otherwise any correctable or stale error retries the bundle.
  assign ue_packet = ue_beat[1];
  assign pc_match  = ue_pc_r == i_x_pc;
  assign ue_take   = head_ue || (!retry_ce && any_ue);
  assign ue_cache  = x_cache_r[ue_packet];
  assign ue_again  = ue_seen_r && pc_match && x_line_match_r[ue_packet];

  assign decide      = i_x_first && !i_flush;
  assign cache_retry = ue_take && ue_cache && !ue_again;
  assign fault_first = ue_take && !cache_retry;

  assign o_retry = i_x_first && ((!head_ue && retry_ce) || cache_retry);
  assign o_fault = i_x_first ? fault_first : x_fault_r;

  // The decision is kept for the later X cycles of a held bundle, because its ring slots can be
  // reloaded once it has left the buffer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_fault_r <= 1'b0;
    end else if (i_x_first) begin
      x_fault_r <= fault_first;
    end
  end

  // entries for the rows of a correctable error
  always_comb begin
    for (int beat = 0; beat < 4; beat++) begin
      entry_ce[beat] = x_ce_r[beat] && x_entry_used_r[beat] && !beat_stale[beat];
    end
    for (int packet = 0; packet < BLOCK_PACKETS; packet++) begin
      row_ce[packet] = entry_ce[2*packet] || entry_ce[2*packet+1];
      o_alloc_valid[packet] = decide && !head_ue && row_ce[packet];
      o_alloc_loc[packet] = x_loc_r[packet];
      for (int word = 0; word < 2; word++) begin
        {o_alloc_row[packet].check[8*word+:8], o_alloc_row[packet].data[64*word+:64]} =
            ecc_correct_syndrome(i_slot_data[x_slot_r+slot_idx_t'(packet)][64*word+:64],
                                 ring_r[x_slot_r+slot_idx_t'(packet)].check[8*word+:8],
                                 ring_r[x_slot_r+slot_idx_t'(packet)].syndrome[word]);
      end
    end
  end

  // uncorrectable cache line
  assign o_inv_valid = decide && cache_retry;
  assign o_inv_way   = x_loc_r[ue_packet].unit;
  assign o_inv_set   = x_loc_r[ue_packet].row[6:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_hand_on) begin
      ue_seen_r <= 1'b0;
    end else if (o_inv_valid) begin
      ue_seen_r <= 1'b1;
      ue_pc_r   <= i_x_pc;
      ue_way_r  <= o_inv_way;
      ue_set_r  <= o_inv_set;
    end
  end

  // events: words entered into the correction buffer, and invalidated lines
  always_comb begin
    ce_words = '0;
    for (int packet = 0; packet < BLOCK_PACKETS; packet++) begin
      if (o_alloc_valid[packet]) begin
        ce_words = ce_words + ECC_CE_W'(x_ce_r[2*packet]) + ECC_CE_W'(x_ce_r[2*packet+1]);
      end
    end
    event_nxt       = '0;
    event_nxt.ce    = ce_words;
    event_nxt.ue    = o_inv_valid;
    event_nxt.cache = o_inv_valid || (o_alloc_valid[0] && o_alloc_loc[0].cache) ||
                      (o_alloc_valid[1] && o_alloc_loc[1].cache);
    event_nxt.word  = {i_x_pc[PC_W-1:3] + PKT_W'(ue_beat[1]), ue_beat[0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event <= '0;
    end else begin
      o_event <= event_nxt;
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_retry_or_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_retry && o_fault));
  a_alloc_only_on_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_alloc_valid != '0) |-> o_retry);
  a_inv_only_on_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inv_valid |-> o_retry);
  a_inv_of_cache_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_inv_valid |-> beat_loc[ue_beat].cache);
  a_stale_word_keeps_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_inv_valid |-> !beat_stale[ue_beat]);
  // The next bundle in X after a retry is the retried one, unless a redirect comes first.
  logic retry_open_r;
  pc_t  retry_pc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      retry_open_r <= 1'b0;
    end else if (i_x_first) begin
      retry_open_r <= o_retry;
      retry_pc_r   <= i_x_pc;
    end
  end

  a_retry_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (retry_open_r && i_x_first && !i_flush) |-> (i_x_pc == retry_pc_r));
  a_fault_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_x_first && !i_flush && !i_x_free) |=> (o_fault == $past(o_fault)));

  // entries by the corrected length
  a_entry_of_used_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid[1] |-> (x_entry_used_r[3:2] != '0));
  a_second_row_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid[1] |-> x_next_r);
  a_refetch_enters_first_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_x_first && i_x_refetch) |-> (x_entry_used_r[3:2] == '0));
  a_length_as_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_x_free && (code_flip == '0) && i_cut_next) |-> (entry_used == used));
`endif

endmodule
