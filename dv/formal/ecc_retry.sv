// ECC retry on the fetch side: a retried bundle is in X again and handed on exactly three cycles
// after its retry, and the entries it made keep it from being retried a second time
module ecc_retry_bound
  import gsi_pkg::*;
  import gsi_ecc_pkg::*;
#(
    localparam int unsigned PTR_W          = FTQ_IDX_W + 1,
    localparam int unsigned TCM_BANK_BYTES = 8192,
    localparam int unsigned ENTRIES        = 4
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_flush,
    input pkt_addr_t                     i_start_pkt,
    input parcel_idx_t                   i_start_entry,
    input pred_ckpt_t                    i_read_ckpt,
    input parcel_t [PACKET_PARCELS-1:0]  i_image,
    input ecc_row_check_t [1:0]          i_error
);

  typedef logic [PTR_W-1:0] ptr_t;

  // request stream
  logic        [1:0]            req_count;
  pkt_addr_t   [1:0]            req_pkt;
  pkt_attr_t   [1:0]            req_attr;
  parcel_idx_t [1:0]            req_entry;
  logic        [1:0]            req_part;
  logic        [1:0][PTR_W-1:0] req_ptr;
  packet_t     [1:0]            l_data;
  ecc_row_check_t [1:0]         l_check;

  // aligner outputs
  logic        [2:0]            credit;
  logic        [1:0][PTR_W-1:0] read_ptr;
  logic                         oldest_valid;
  ptr_t                         oldest_ptr;
  logic                         fix_valid;
  restart_t                     fix;
  ptr_t                         fix_ptr;
  logic                         btb_inval_valid;
  pkt_addr_t                    btb_inval_pkt;
  logic                         btb_inval_way;
  logic                         raw_valid;
  raw_bundle_t                  raw;
  logic                         x_held;
  logic                         x_wait_parked;
  logic        [1:0]            ring_head;
  logic        [2:0]            ring_occ;
  logic        [1:0]            ring_live;
  packet_t     [BUF_PACKETS-1:0] ring_data;
  logic                         x_free;
  logic                         x_first;
  logic        [3:0]            cut_beats;
  parcel_idx_t                  cut_start;
  len_code_t                    cut_len_code;
  logic                         cut_next;
  logic        [3:0]            beat_faulted;
  logic                         x_refetch;

  // ECC decision
  logic                         ecc_retry;
  logic                         ecc_fault;
  ecc_loc_t    [1:0]            a_loc;
  logic        [1:0]            alloc_valid;
  ecc_loc_t    [1:0]            alloc_loc;
  ecc_row_t    [1:0]            alloc_row;
  ecc_event_t                   ecc_event;
  logic                         inv_valid;
  logic                         inv_way;
  logic        [6:0]            inv_set;

  pkt_addr_t   [1:0]            flight_pkt_r;
  logic                         hand_on;

  block_pred_t [1:0]            no_pred;
  xid_t        [1:0]            no_id;

  assign no_pred = '0;
  assign no_id   = '0;

  gsi_aligner #(
      .DECOMP_EN(1'b1)
  ) u_aligner (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_req_count      (req_count),
      .i_req_pkt        (req_pkt),
      .i_req_attr       (req_attr),
      .i_req_entry      (req_entry),
      .i_req_part       (req_part),
      .i_req_ptr        (req_ptr),
      .i_req_kill       (2'b00),
      .o_credit         (credit),
      .i_cut_hold       (1'b0),
      .i_l_data         (l_data),
      .i_l_beat_valid   ({2'b11, 2'b11}),
      .i_l_beat_fault   ({FAULT_NONE, FAULT_NONE, FAULT_NONE, FAULT_NONE}),
      .i_l_id           (no_id),
      .i_l_defer        (2'b00),
      .i_defer_done     (2'b00),
      .i_defer_id       (no_id),
      .i_fwd_data       ('0),
      .i_fwd_valid      ('0),
      .i_fwd_fault      ('0),
      .o_read_ptr       (read_ptr),
      .i_read_ckpt      (i_read_ckpt),
      .i_read_pred_valid(2'b11),
      .i_read_pred      (no_pred),
      .i_fill_valid     (1'b0),
      .i_fill_ptr       ('0),
      .i_pred           (no_pred[0]),
      .o_oldest_valid   (oldest_valid),
      .o_oldest_ptr     (oldest_ptr),
      .o_fix_valid      (fix_valid),
      .o_fix            (fix),
      .o_fix_ptr        (fix_ptr),
      .o_btb_inval_valid(btb_inval_valid),
      .o_btb_inval_pkt  (btb_inval_pkt),
      .o_btb_inval_way  (btb_inval_way),
      .o_raw_valid      (raw_valid),
      .o_raw            (raw),
      .i_raw_ready      (1'b1),
      .i_lpred          ('0),
      .i_lbuf_en        (1'b0),
      .o_x_held         (x_held),
      .o_x_wait_parked  (x_wait_parked),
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

  gsi_fetch_ecc #(
      .TCM_BANK_BYTES(TCM_BANK_BYTES)
  ) u_ecc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (i_flush),
      .i_check            (1'b1),
      .i_a_pkt            (req_pkt),
      .i_a_cache          (2'b00),
      .o_a_loc            (a_loc),
      .i_l_data           (l_data),
      .i_l_check          (l_check),
      .i_l_macro          (2'b11),
      .i_l_cache          (2'b00),
      .i_l_way            (2'b00),
      .i_l_pkt            (flight_pkt_r),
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
      .i_x_pc             (raw.pc),
      .i_hand_on          (hand_on),
      .o_retry            (ecc_retry),
      .o_fault            (ecc_fault),
      .o_alloc_valid      (alloc_valid),
      .o_alloc_loc        (alloc_loc),
      .o_alloc_row        (alloc_row),
      .o_inv_valid        (inv_valid),
      .o_inv_way          (inv_way),
      .o_inv_set          (inv_set),
      .i_notice           ('0),
      .o_event            (ecc_event)
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  logic restart;

  assign restart = i_flush || fix_valid;
  assign hand_on = raw_valid;

  // Memory image: free parcels for the eight parcel positions of a packet, fixed in the reset
  // cycle, with plain headers (no transfer, loop, hint or wait) so that only ECC restarts fetch.
  // The check bits carry one free error pattern for even packets and one for odd packets, which
  // can be clean, correctable or not, and a row held in an entry reads clean.
  parcel_t [PACKET_PARCELS-1:0] image_r;
  ecc_row_check_t [1:0]         error_r;

  always_ff @(posedge i_clk) begin
    if (init_r) begin
      image_r <= i_image;
      error_r <= i_error;
    end
  end

  // Fetch: the two packets from the restart address after each restart, then a sequential
  // stream, read as soon as the buffer has room, with the data one cycle later as from the TCM.
  logic                started_r;
  pkt_addr_t           next_pkt_r;
  logic                next_part_r;
  ptr_t                next_ptr_r;
  pkt_addr_t           restart_pkt_r;
  parcel_idx_t         restart_entry_r;

  always_comb begin
    req_count = (credit >= 3'd2) ? 2'd2 : credit[1:0];
    for (int lane = 0; lane < 2; lane++) begin
      req_pkt[lane]              = (started_r ? next_pkt_r : restart_pkt_r) + pkt_addr_t'(lane);
      req_part[lane]             = started_r ? (next_part_r ^ 1'(lane)) : 1'(lane);
      req_ptr[lane]              = next_ptr_r + ptr_t'(started_r ? (next_part_r && (lane == 1)) :
                                                                  1'b0);
      req_entry[lane]            = (!started_r && (lane == 0)) ? restart_entry_r : '0;
      req_attr[lane]             = '0;
      req_attr[lane].in_tcm      = 1'b1;
    end
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      started_r       <= 1'b0;
      next_ptr_r      <= next_ptr_r + 1'b1;
      next_part_r     <= 1'b0;
      restart_pkt_r   <= i_start_pkt;
      restart_entry_r <= i_start_entry;
    end else if (fix_valid) begin
      started_r       <= 1'b0;
      next_ptr_r      <= next_ptr_r + 1'b1;
      next_part_r     <= 1'b0;
      restart_pkt_r   <= fix.target[PC_W-1:3];
      restart_entry_r <= fix.target[2:0];
    end else if (req_count != 2'd0) begin
      started_r   <= 1'b1;
      next_pkt_r  <= req_pkt[0] + pkt_addr_t'(req_count);
      next_part_r <= req_part[0] ^ (req_count == 2'd1);
      next_ptr_r  <= req_ptr[0] + ptr_t'(req_part[0] || (req_count == 2'd2));
    end
    flight_pkt_r <= req_pkt;
  end

  // correction-buffer entries, oldest first, as rows made clean
  logic     [ENTRIES-1:0] entry_valid_r;
  ecc_loc_t [ENTRIES-1:0] entry_loc_r;
  logic     [1:0]         a_hit;
  logic     [1:0]         l_hit_r;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      a_hit[lane] = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (entry_valid_r[entry] && (entry_loc_r[entry] == a_loc[lane])) a_hit[lane] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    l_hit_r <= a_hit;
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else begin
      if (alloc_valid[0] && alloc_valid[1]) begin
        entry_valid_r <= {entry_valid_r[ENTRIES-3:0], 2'b11};
        entry_loc_r   <= {entry_loc_r[ENTRIES-3:0], alloc_loc[1], alloc_loc[0]};
      end else if (alloc_valid != 2'b00) begin
        entry_valid_r <= {entry_valid_r[ENTRIES-2:0], 1'b1};
        entry_loc_r   <= {entry_loc_r[ENTRIES-2:0], alloc_valid[0] ? alloc_loc[0] : alloc_loc[1]};
      end
    end
  end

  // A row held in an entry reads as its correction left it. Three or more flipped check bits can
  // alias a data column, and the entry then holds that data bit flipped, header bits included.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int parcel = 0; parcel < PACKET_PARCELS; parcel++) begin
        l_data[lane][PARCEL_BITS*parcel+:PARCEL_BITS] = {
          image_r[parcel][15:14], 8'h00, image_r[parcel][5:0]
        };
      end
      l_check[lane] = ecc_encode_row(l_data[lane]) ^ error_r[flight_pkt_r[lane][0]];
      if (l_hit_r[lane]) begin
        for (int word = 0; word < 2; word++) begin
          {l_check[lane][8*word+:8], l_data[lane][64*word+:64]} = ecc_correct_syndrome(
              l_data[lane][64*word+:64], l_check[lane][8*word+:8],
              error_r[flight_pkt_r[lane][0]][8*word+:8]);
        end
      end
    end
  end

  // the first retried bundle, followed while no flush comes
  logic       tracked_r;
  pc_t        tracked_pc_r;
  logic [2:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tracked_r <= 1'b0;
      age_r     <= '0;
    end else if (!tracked_r && x_first && ecc_retry) begin
      tracked_r    <= 1'b1;
      tracked_pc_r <= raw.pc;
      age_r        <= 3'd1;
    end else if (tracked_r && (age_r != 3'd7)) begin
      age_r <= age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r && !i_flush && tracked_r) begin
      // nothing is handed on between the retry and the bundle's return
      if (age_r < 3'd3) assert (!hand_on);
      // back in X in the third cycle, handed on and not retried again
      if (age_r == 3'd3) begin
        assert (x_first);
        assert (raw.pc == tracked_pc_r);
        assert (!ecc_retry);
        assert (hand_on);
      end
    end
  end

  logic unused;
  assign unused = ^{oldest_valid, oldest_ptr, fix_ptr, btb_inval_valid, btb_inval_pkt,
                    btb_inval_way, x_held, x_wait_parked, read_ptr, alloc_row, ecc_event,
                    inv_valid, inv_way, inv_set};

endmodule
