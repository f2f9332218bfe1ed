// Fetch buffer and aligner
//
// Packets read from the TCM or the cache land in a four-packet ring, and the two packets at its
// head (either one possibly still arriving from the SRAM) form a 16-parcel window from which one
// bundle a cycle is cut into the raw bundle register. A packet that missed in the cache keeps its
// slot and collects its two beats from the line buffer it waits on, each with its own fault.
// The cut does not wait for a block's prediction, so a bundle that ends at a predicted taken exit
// is recognised in X. There the rest of the exit block is dropped and that cycle's cut is killed,
// which is the single idle cycle of a taken exit.
module gsi_aligner
  import gsi_pkg::*;
#(
    parameter  bit          DECOMP_EN = 1'b1,
    localparam int unsigned PTR_W     = FTQ_IDX_W + 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_flush,
    input  logic        [      1:0]            i_req_count,
    input  pkt_addr_t   [      1:0]            i_req_pkt,
    input  pkt_attr_t   [      1:0]            i_req_attr,
    input  parcel_idx_t [      1:0]            i_req_entry,
    input  logic        [      1:0]            i_req_part,
    input  logic        [      1:0][PTR_W-1:0] i_req_ptr,
    input  logic        [      1:0]            i_req_kill,
    output logic        [      2:0]            o_credit,
    input  logic                               i_cut_hold,
    input  packet_t     [      1:0]            i_l_data,
    input  logic        [      1:0][      1:0] i_l_beat_valid,
    input  fault_e      [      1:0][      1:0] i_l_beat_fault,
    input  xid_t        [      1:0]            i_l_id,
    input  logic        [      1:0]            i_l_defer,
    input  logic        [      1:0]            i_defer_done,
    input  xid_t        [      1:0]            i_defer_id,
    input  beat_t       [XREADS-1:0][LINE_BEATS-1:0] i_fwd_data,
    input  logic        [XREADS-1:0][LINE_BEATS-1:0] i_fwd_valid,
    input  fault_e      [XREADS-1:0][LINE_BEATS-1:0] i_fwd_fault,
    output logic        [      1:0][PTR_W-1:0] o_read_ptr,
    input  pred_ckpt_t                         i_read_ckpt,
    input  logic        [      1:0]            i_read_pred_valid,
    input  block_pred_t [      1:0]            i_read_pred,
    input  logic                               i_fill_valid,
    input  logic        [PTR_W-1:0]            i_fill_ptr,
    input  block_pred_t                        i_pred,
    output logic                               o_oldest_valid,
    output logic        [PTR_W-1:0]            o_oldest_ptr,
    output logic                               o_fix_valid,
    output restart_t                           o_fix,
    output logic        [PTR_W-1:0]            o_fix_ptr,
    output logic                               o_btb_inval_valid,
    output pkt_addr_t                          o_btb_inval_pkt,
    output logic                               o_btb_inval_way,
    output logic                               o_raw_valid,
    output raw_bundle_t                        o_raw,
    output pc_t                                o_raw_seq_next,
    input  logic                               i_raw_ready,
    // loop predictor pass-through
    input  loop_stack_t                        i_lpred,
    input  logic                               i_lbuf_en,
    output logic                               o_x_held,
    output logic                               o_x_corrected,
    output logic                               o_x_wait_parked,
    // ECC view of the ring and the cut, and the decision in X
    output logic        [      1:0]            o_head,
    output logic        [      2:0]            o_occ,
    output logic        [      1:0]            o_live,
    output packet_t     [BUF_PACKETS-1:0]      o_slot_data,
    output logic                               o_x_free,
    output logic                               o_x_first,
    output logic        [      3:0]            o_cut_beats,
    output parcel_idx_t                        o_cut_start,
    output len_code_t                          o_cut_len_code,
    output logic                               o_cut_next,
    output logic        [      3:0]            o_beat_faulted,
    output logic                               o_x_refetch,
    input  logic                               i_ecc_retry,
    input  logic                               i_ecc_fault
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [1:0] slot_idx_t;

  typedef struct packed {
    pkt_addr_t   pkt;
    ptr_t        ptr;
    logic        part;
    parcel_idx_t entry;
    logic        static_mode;
  } pkt_meta_t;

  // packets in flight from the TCM
  pkt_meta_t   [               1:0]      flight_r;
  logic        [               1:0]      live_r;
  logic        [               1:0]      live_nxt;

  // fetch buffer
  packet_t     [   BUF_PACKETS-1:0]      slot_data_r;
  logic        [   BUF_PACKETS-1:0][1:0] slot_bvalid_r;
  fault_e      [   BUF_PACKETS-1:0][1:0] slot_bfault_r;
  xid_t        [   BUF_PACKETS-1:0]      slot_id_r;
  logic        [   BUF_PACKETS-1:0]      slot_defer_r;
  pkt_meta_t   [   BUF_PACKETS-1:0]      slot_meta_r;
  slot_idx_t                             head_r;
  slot_idx_t                             head_nxt;
  logic        [               2:0]      occ_r;
  logic        [               2:0]      occ_nxt;
  parcel_idx_t                           offset_r;
  parcel_idx_t                           offset_nxt;
  logic                                  at_entry_r;
  logic                                  at_entry_nxt;
  logic                                  stop_r;
  logic                                  stop_nxt;

  // window of the two head packets
  logic        [               2:0]      held;
  logic                                  have0;
  logic                                  have1;
  pkt_meta_t   [               1:0]      window_meta;
  packet_t     [               1:0]      window_data;
  logic        [               1:0][1:0] window_bvalid;
  fault_e      [               1:0][1:0] window_bfault;
  parcel_t     [              15:0]      window;
  logic        [               3:0]      beat_valid;
  fault_e      [               3:0]      beat_fault;

  // cut
  parcel_idx_t                           start;
  parcel_t     [   MAX_PARCELS-1:0]      cut_parcels;
  bundle_len_t [PACKET_PARCELS-1:0]      head_len;
  len_code_t   [PACKET_PARCELS-1:0]      head_code;
  logic        [PACKET_PARCELS-1:0][4:0] head_stop;
  logic        [PACKET_PARCELS-1:0][3:0] head_beats;
  logic        [               3:0]      cut_beats;
  logic                                  head_valid;
  logic                                  head_fault;
  logic                                  beats_valid;
  fault_e                                cut_fault_code;
  bundle_len_t                           cut_len;
  logic        [               4:0]      stop_pos;
  pkt_addr_t   [               2:0]      head_pkt_step;
  pkt_addr_t                             seq_pkt;
  logic                                  straddle;
  logic                                  contig;
  logic                                  cut_fault;
  logic                                  data_ready;
  logic                                  x_free;
  logic                                  cut;
  logic        [               1:0]      consumed;
  logic        [               1:0]      dropped;
  logic        [               1:0]      removed;
  slot_idx_t   [               3:0]      head_step;
  logic        [               3:0][2:0] occ_step;

  // exit of the window's blocks
  logic                                  known0;
  logic                                  known1;
  logic                                  late0;
  logic                                  late1;

  // X register
  logic                                  raw_valid_r;
  logic                                  raw_valid_nxt;
  raw_bundle_t                           raw_r;
  logic                                  x_first_r;
  logic        [               3:0]      x_last_r;
  pc_t                                   x_seq_next_r;
  logic                                  x_contig_r;
  logic                                  x_head_fault_r;
  logic                                  x_refetch;
  ptr_t                                  x_last_ptr_r;
  logic                                  x_known_r;
  logic        [               3:0]      x_known_pos_r;
  logic                                  x_late_r;
  logic                                  x_late_high_r;
  block_pred_t                           x_exit_pred_r;
  pkt_addr_t                             x_exit_pkt_r;
  ptr_t                                  x_exit_ptr_r;

  // predecode results
  fault_e                                x_fault;
  pc_t                                   x_next;
  logic                                  x_taken;
  logic                                  x_corrected;
  logic                                  x_btb_hit;
  logic                                  x_relocate;
  logic                                  x_kill_cut;
  logic                                  x_stop;
  logic                                  x_drop;

  // flush of everything fetched after the bundle in X
  logic                                  restart;

  // credit from registered state only
  assign held     = occ_r + {1'b0, live_r};
  assign o_credit = 3'd4 - held;

  // window: buffered packets first, then the ones arriving from the SRAM
  always_comb begin
    window_meta[0]   = flight_r[0];
    window_data[0]   = i_l_data[0];
    window_bvalid[0] = i_l_beat_valid[0];
    window_bfault[0] = i_l_beat_fault[0];
    window_meta[1]   = flight_r[1];
    window_data[1]   = i_l_data[1];
    window_bvalid[1] = i_l_beat_valid[1];
    window_bfault[1] = i_l_beat_fault[1];
    if (occ_r >= 3'd2) begin
      window_meta[0]   = slot_meta_r[head_r];
      window_data[0]   = slot_data_r[head_r];
      window_bvalid[0] = slot_bvalid_r[head_r];
      window_bfault[0] = slot_bfault_r[head_r];
      window_meta[1]   = slot_meta_r[head_r+1'b1];
      window_data[1]   = slot_data_r[head_r+1'b1];
      window_bvalid[1] = slot_bvalid_r[head_r+1'b1];
      window_bfault[1] = slot_bfault_r[head_r+1'b1];
    end else if (occ_r == 3'd1) begin
      window_meta[0]   = slot_meta_r[head_r];
      window_data[0]   = slot_data_r[head_r];
      window_bvalid[0] = slot_bvalid_r[head_r];
      window_bfault[0] = slot_bfault_r[head_r];
      window_meta[1]   = flight_r[0];
      window_data[1]   = i_l_data[0];
      window_bvalid[1] = i_l_beat_valid[0];
      window_bfault[1] = i_l_beat_fault[0];
    end
  end

  assign have0  = held != 3'd0;
  assign have1  = held >= 3'd2;
  assign window = window_data;

  // beats of the window, four parcels each
  assign beat_valid = {window_bvalid[1] & {2{have1}}, window_bvalid[0] & {2{have0}}};
  assign beat_fault = {window_bfault[1], window_bfault[0]};

  // bundle at the head
  assign start  = at_entry_r ? window_meta[0].entry : offset_r;

  always_comb begin
    for (int parcel = 0; parcel < MAX_PARCELS; parcel++) begin
      cut_parcels[parcel] = window[4'(start)+4'(parcel)];
    end
  end

  // The header always lies in the first packet, so its length is decoded at all eight parcels in
  // parallel and then picked by the start parcel, which keeps the parcel mux out of the head
  // update. The stop parcel and the beats a bundle covers are read from a table of every length
  // code, the six header bits that set the length, so neither the length sum nor a carry chain
  // lies between the SRAM data and the head update.
  always_comb begin
    for (int parcel = 0; parcel < PACKET_PARCELS; parcel++) begin
      head_len[parcel]   = bundle_len(header_t'(window_data[0][PARCEL_BITS*parcel+:PARCEL_BITS]));
      head_code[parcel]  = window_data[0][PARCEL_BITS*parcel+:LEN_CODE_W];
      head_stop[parcel]  = '0;
      head_beats[parcel] = '0;
      for (int code = 0; code < 2 ** LEN_CODE_W; code++) begin
        if (head_code[parcel] == len_code_t'(code)) begin
          head_stop[parcel]  = code_stop(parcel_idx_t'(parcel), len_code_t'(code));
          head_beats[parcel] = stop_beats(parcel >= 4, head_stop[parcel]);
        end
      end
    end
  end

  assign cut_len    = head_len[start];
  assign stop_pos   = head_stop[start];
  assign straddle   = stop_pos > 5'd8;
  assign cut_beats  = head_beats[start];
  assign contig     = window_meta[1].pkt == window_meta[0].pkt + 1'b1;

  // The address after the bundle is registered beside it, so predecode's loop-end compare starts
  // from a register. The bundle ends at most two packets on, and stop_pos picks the packet.
  always_comb begin
    for (int step = 0; step < 3; step++) begin
      head_pkt_step[step] = window_meta[0].pkt + PKT_W'(step);
    end
    case (stop_pos[4:3])
      2'd0:    seq_pkt = head_pkt_step[0];
      2'd1:    seq_pkt = head_pkt_step[1];
      default: seq_pkt = head_pkt_step[2];
    endcase
  end

  // The header's beat alone decides a faulted header, because its length is garbage then.
  assign head_valid = beat_valid[{1'b0, start[2]}];
  assign head_fault = beat_fault[{1'b0, start[2]}] != FAULT_NONE;
  assign beats_valid = &(beat_valid | ~cut_beats);

  always_comb begin
    cut_fault_code = FAULT_NONE;
    for (int beat = 3; beat >= 0; beat--) begin
      if (cut_beats[beat] && beat_valid[beat] && (beat_fault[beat] != FAULT_NONE)) begin
        cut_fault_code = beat_fault[beat];
      end
    end
    if (head_fault) cut_fault_code = beat_fault[{1'b0, start[2]}];
  end

  assign cut_fault  = cut_fault_code != FAULT_NONE;
  assign data_ready = have0 && head_valid && (head_fault || beats_valid);
  assign x_free     = !raw_valid_r || i_raw_ready;
  assign cut        = data_ready && x_free && !stop_r && !x_kill_cut && !i_flush &&
                      !i_cut_hold;

  // A faulted bundle is the last one, so its garbage length never moves the head.
  assign consumed   = cut_fault ? 2'd0 : stop_pos[4:3];

  // packets of the exit block still at the head after a taken exit
  always_comb begin
    dropped = 2'd0;
    if (have0 && (window_meta[0].ptr == x_exit_ptr_r)) begin
      dropped = 2'd1;
      if (have1 && (window_meta[1].ptr == x_exit_ptr_r)) begin
        dropped = 2'd2;
      end
    end
  end

  assign removed = cut ? consumed : x_relocate ? dropped : 2'd0;

  // buffer pointers
  assign restart = i_flush || o_fix_valid;

  // The head and occupancy are stepped from registered state for every count, and the count,
  // which waits for the cut, only picks among them.
  always_comb begin
    for (int count = 0; count < 4; count++) begin
      head_step[count] = head_r + slot_idx_t'(count);
      occ_step[count]  = held - 3'(count);
    end
  end

  always_comb begin
    head_nxt = '0;
    occ_nxt  = '0;
    for (int count = 0; count < 4; count++) begin
      if (removed == 2'(count)) begin
        head_nxt = head_nxt | head_step[count];
        occ_nxt  = occ_nxt | occ_step[count];
      end
    end
    offset_nxt   = offset_r;
    at_entry_nxt = at_entry_r;
    if (cut) begin
      offset_nxt   = stop_pos[2:0];
      at_entry_nxt = 1'b0;
    end else if (x_relocate) begin
      at_entry_nxt = 1'b1;
    end
    if (restart) begin
      occ_nxt      = '0;
      at_entry_nxt = 1'b1;
    end
  end

  always_comb begin
    stop_nxt = stop_r;
    if (i_flush || x_drop) begin
      stop_nxt = 1'b0;
    end else if ((cut && cut_fault) || x_stop) begin
      stop_nxt = 1'b1;
    end
  end

  // Packets of a killed T block, or read in the cycle of a restart, are dropped when they land.
  always_comb begin
    live_nxt = 2'd0;
    if (!restart && !i_req_kill[0]) begin
      live_nxt = i_req_count;
      if ((i_req_count == 2'd2) && i_req_kill[1]) begin
        live_nxt = 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= '0;
      head_r     <= '0;
      occ_r      <= '0;
      offset_r   <= '0;
      at_entry_r <= 1'b1;
      stop_r     <= 1'b0;
    end else begin
      live_r     <= live_nxt;
      head_r     <= head_nxt;
      occ_r      <= occ_nxt;
      offset_r   <= offset_nxt;
      at_entry_r <= at_entry_nxt;
      stop_r     <= stop_nxt;
    end
  end

  // packet data and metadata
  always_ff @(posedge i_clk) begin
    for (int packet = 0; packet < 2; packet++) begin
      flight_r[packet].pkt         <= i_req_pkt[packet];
      flight_r[packet].ptr         <= i_req_ptr[packet];
      flight_r[packet].part        <= i_req_part[packet];
      flight_r[packet].entry       <= i_req_entry[packet];
      flight_r[packet].static_mode <= i_req_attr[packet].static_mode;
    end

    // A slot still waiting for a beat takes it from its line buffer as soon as it is there. A slot
    // whose miss was deferred learns its buffer when the cache allocates one.
    for (int slot = 0; slot < BUF_PACKETS; slot++) begin
      if (slot_defer_r[slot] && i_defer_done[slot_id_r[slot][0]]) begin
        slot_defer_r[slot] <= 1'b0;
        slot_id_r[slot]    <= i_defer_id[slot_id_r[slot][0]];
      end
      for (int beat = 0; beat < 2; beat++) begin
        if (!slot_defer_r[slot] && !slot_bvalid_r[slot][beat] &&
            i_fwd_valid[slot_id_r[slot]][{slot_meta_r[slot].pkt[0], 1'(beat)}]) begin
          slot_data_r[slot][AXI_DATA_W*beat+:AXI_DATA_W] <=
              i_fwd_data[slot_id_r[slot]][{slot_meta_r[slot].pkt[0], 1'(beat)}];
          slot_bfault_r[slot][beat] <=
              i_fwd_fault[slot_id_r[slot]][{slot_meta_r[slot].pkt[0], 1'(beat)}];
          slot_bvalid_r[slot][beat] <= 1'b1;
        end
      end
    end

    for (int packet = 0; packet < 2; packet++) begin
      if (packet < int'(live_r)) begin
        slot_data_r[head_r+occ_r[1:0]+slot_idx_t'(packet)]   <= i_l_data[packet];
        slot_meta_r[head_r+occ_r[1:0]+slot_idx_t'(packet)]   <= flight_r[packet];
        slot_bvalid_r[head_r+occ_r[1:0]+slot_idx_t'(packet)] <= i_l_beat_valid[packet];
        slot_bfault_r[head_r+occ_r[1:0]+slot_idx_t'(packet)] <= i_l_beat_fault[packet];
        slot_id_r[head_r+occ_r[1:0]+slot_idx_t'(packet)]     <= i_l_id[packet];
        slot_defer_r[head_r+occ_r[1:0]+slot_idx_t'(packet)]  <= i_l_defer[packet];
        if (i_l_defer[packet] && i_defer_done[i_l_id[packet][0]]) begin
          slot_id_r[head_r+occ_r[1:0]+slot_idx_t'(packet)]    <= i_defer_id[i_l_id[packet][0]];
          slot_defer_r[head_r+occ_r[1:0]+slot_idx_t'(packet)] <= 1'b0;
        end
      end
    end
  end

  // block prediction of the window, registered or arriving this cycle
  assign o_read_ptr[0] = window_meta[0].ptr;
  assign o_read_ptr[1] = window_meta[1].ptr;

  assign known0 = have0 && i_read_pred_valid[0] && i_read_pred[0].exit_valid &&
                  (i_read_pred[0].exit_second == window_meta[0].part);
  assign known1 = have1 && i_read_pred_valid[1] && i_read_pred[1].exit_valid &&
                  (i_read_pred[1].exit_second == window_meta[1].part);
  assign late0 = have0 && !i_read_pred_valid[0] && i_fill_valid &&
                 (i_fill_ptr == window_meta[0].ptr);
  assign late1 = have1 && !i_read_pred_valid[1] && i_fill_valid &&
                 (i_fill_ptr == window_meta[1].ptr) && !window_meta[1].part;

  // raw bundle register
  always_comb begin
    raw_valid_nxt = raw_valid_r;
    if (i_flush) begin
      raw_valid_nxt = 1'b0;
    end else if (cut) begin
      raw_valid_nxt = 1'b1;
    end else if (x_drop || (raw_valid_r && i_raw_ready)) begin
      raw_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_valid_r <= 1'b0;
      x_first_r   <= 1'b0;
    end else begin
      raw_valid_r <= raw_valid_nxt;
      x_first_r   <= cut;
    end
  end

  always_ff @(posedge i_clk) begin
    // The X register loads whenever X is free, valid or not, which keeps the late cut decision
    // off the enable of its 500 flops.
    if (x_free) begin
      raw_r.pc <= {window_meta[0].pkt, start};
      raw_r.len <= cut_len;
      raw_r.parcels <= cut_parcels;
      raw_r.fault <= cut_fault_code;
      raw_r.pred_next <= '0;
      raw_r.pred_taken <= 1'b0;
      raw_r.static_mode <= window_meta[0].static_mode;
      raw_r.lbuf_en <= i_lbuf_en;
      raw_r.btb_hit <= 1'b0;
      raw_r.btb_way <= 1'b0;
      raw_r.ftq <= window_meta[0].ptr[FTQ_IDX_W-1:0];
      raw_r.ckpt <= i_read_ckpt;

      x_last_r <= stop_pos[3:0] - 1'b1;
      x_seq_next_r <= {seq_pkt, stop_pos[2:0]};
      x_contig_r <= contig;
      x_head_fault_r <= head_fault;
      x_last_ptr_r <= straddle ? window_meta[1].ptr : window_meta[0].ptr;
      x_known_r <= known0 || known1;
      x_known_pos_r     <= known0 ? {1'b0, i_read_pred[0].exit_parcel} :
                                    {1'b1, i_read_pred[1].exit_parcel};
      x_late_r <= !known0 && !known1 && (late0 || late1);
      x_late_high_r <= !late0;
      x_exit_pred_r <= known0 ? i_read_pred[0] : known1 ? i_read_pred[1] : i_pred;
      x_exit_pkt_r <= (known0 || late0) ? window_meta[0].pkt : window_meta[1].pkt;
      x_exit_ptr_r <= (known0 || late0) ? window_meta[0].ptr : window_meta[1].ptr;
    end
  end

  // predecode in X
  gsi_predecode #(
      .DECOMP_EN(DECOMP_EN)
  ) u_predecode (
      .i_first          (raw_valid_r && x_first_r),
      .i_pc             (raw_r.pc),
      .i_len            (raw_r.len),
      .i_seq_next       (x_seq_next_r),
      .i_parcels        (raw_r.parcels),
      .i_fetch_fault    (raw_r.fault),
      .i_static_mode    (raw_r.static_mode),
      .i_ckpt           (raw_r.ckpt),
      .i_last           (x_last_r),
      .i_contig         (x_contig_r),
      .i_head_fault     (x_head_fault_r),
      .i_known          (x_known_r),
      .i_known_pos      (x_known_pos_r),
      .i_late           (x_late_r),
      .i_late_high      (x_late_high_r),
      .i_exit_valid     (x_exit_pred_r.exit_valid),
      .i_exit_second    (x_exit_pred_r.exit_second),
      .i_exit_parcel    (x_exit_pred_r.exit_parcel),
      .i_exit_kind      (x_exit_pred_r.exit_kind),
      .i_exit_loop      (x_exit_pred_r.exit_loop),
      .i_exit_target    (x_exit_pred_r.target),
      .i_exit_pkt       (x_exit_pkt_r),
      .i_lpred          (i_lpred),
      .i_lbuf_en        (raw_r.lbuf_en),
      .i_ecc_retry      (i_ecc_retry),
      .i_ecc_fault      (i_ecc_fault),
      .o_fault          (x_fault),
      .o_next           (x_next),
      .o_taken          (x_taken),
      .o_corrected      (x_corrected),
      .o_btb_hit        (x_btb_hit),
      .o_fix_valid      (o_fix_valid),
      .o_fix            (o_fix),
      .o_btb_inval_valid(o_btb_inval_valid),
      .o_btb_inval_pkt  (o_btb_inval_pkt),
      .o_relocate       (x_relocate),
      .o_kill_cut       (x_kill_cut),
      .o_stop           (x_stop),
      .o_drop           (x_drop),
      .o_refetch        (x_refetch),
      .o_wait_parked    (o_x_wait_parked)
  );

  assign o_btb_inval_way = x_exit_pred_r.btb_way;
  assign o_x_held        = raw_valid_r;
  assign o_x_corrected   = x_corrected;
  assign o_fix_ptr       = x_last_ptr_r;

  always_comb begin
    o_raw            = raw_r;
    o_raw.fault      = x_fault;
    o_raw.pred_next  = x_next;
    o_raw.pred_taken = x_taken;
    o_raw.btb_hit    = x_btb_hit;
    o_raw.btb_way    = x_exit_pred_r.btb_way;
  end
  assign o_raw_valid = raw_valid_r && !x_drop && !i_flush;
  assign o_raw_seq_next = x_seq_next_r;

  // ECC view
  assign o_head          = head_r;
  assign o_occ           = occ_r;
  assign o_live          = live_r;
  assign o_slot_data     = slot_data_r;
  assign o_x_free        = x_free;
  assign o_x_first       = raw_valid_r && x_first_r;

  // A cut that reaches a packet which does not follow its first one took a false exit, so
  // predecode fetches it again. The ECC decision takes this from the cut's registers, because
  // predecode's own flag comes after the header decode and is too late for it.
  assign o_x_refetch = !x_head_fault_r && x_last_r[3] && !x_contig_r;
  assign o_cut_beats     = cut_beats;
  assign o_cut_start     = start;
  assign o_cut_len_code  = head_code[start];
  assign o_cut_next      = have1 && contig;

  always_comb begin
    for (int beat = 0; beat < 4; beat++) begin
      o_beat_faulted[beat] = beat_valid[beat] && (beat_fault[beat] != FAULT_NONE);
    end
  end

  // oldest block still held
  assign o_oldest_valid = held != 3'd0;
  assign o_oldest_ptr = (occ_r != 3'd0) ? slot_meta_r[head_r].ptr : flight_r[0].ptr;

  // assertions
`ifndef SYNTHESIS
  a_wrong_cut_refetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_valid_r |-> (o_x_refetch == x_refetch));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= 3'(BUF_PACKETS));
  a_request_within_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) {1'b0, i_req_count} <= o_credit);
  a_frees_at_most_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) removed <= 2'd2);
  a_raw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && o_raw_valid && !i_raw_ready && !i_flush) |=>
    (raw_valid_r && $stable(
      raw_r.pc
  ) && $stable(
      raw_r.fault
  )));
  a_cut_into_free_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut |-> x_free);
  a_idle_after_taken_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_relocate |-> !cut);
  a_exit_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cut && known0) |-> (i_read_pred[0].exit_parcel >= start));
  a_late_block_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cut && late0) |-> !window_meta[0].part);
  a_prediction_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cut && !i_read_pred_valid[0]) |-> late0);
  a_stopped_after_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_r |-> !cut);
  a_seq_next_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    raw_valid_r |-> (x_seq_next_r == raw_r.pc + pc_t'(raw_r.len)));

  // hand-on order
  // Each bundle handed on starts where the one before it ended. A correction or a taken exit
  // raised by the bundle in X ends the run after that bundle, a dropped one ends it at once, and
  // a flush ends it and empties X. The proof is dv/formal/aligner.sby.
  logic hand_on;
  logic seq_known_r;
  pc_t  seq_next_r;
  logic seq_last_r;
  logic seq_faulted_r;
  logic seq_break;

  assign hand_on   = o_raw_valid && i_raw_ready;
  assign seq_break = o_fix_valid || x_relocate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || (seq_break && !o_raw_valid)) begin
      seq_known_r <= 1'b0;
      seq_last_r  <= 1'b0;
    end else if (hand_on) begin
      seq_known_r <= !(seq_last_r || seq_break);
      seq_last_r  <= 1'b0;
      seq_next_r  <= o_raw.pc + pc_t'(o_raw.len);
    end else if (seq_break) begin
      seq_last_r <= 1'b1;
    end
    if (!i_rst_n || i_flush) begin
      seq_faulted_r <= 1'b0;
    end else if (hand_on && (o_raw.fault != FAULT_NONE)) begin
      seq_faulted_r <= 1'b1;
    end
  end

  a_hand_on_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (hand_on && seq_known_r) |-> (o_raw.pc == seq_next_r));
  a_nothing_after_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_faulted_r |-> !hand_on);
  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush |=> (!raw_valid_r && (live_r == '0) && (occ_r == '0)));
`endif

endmodule
