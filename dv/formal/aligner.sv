// Fetch buffer and aligner: bundles are handed on in address order, each parcel once and with the
// bytes of its own address, and nothing read before a flush or a correction is handed on after it
module aligner_order
  import gsi_pkg::*;
#(
    parameter  bit          CORRECTIONS = 1'b0,
    localparam int unsigned PTR_W       = FTQ_IDX_W + 1
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_flush,
    input logic       [     1:0] i_req_count,
    input pkt_addr_t             i_start_pkt,
    input parcel_idx_t           i_start_entry,
    input logic       [     1:0] i_static_mode,
    input logic                  i_cut_hold,
    input logic                  i_raw_ready,
    input pred_ckpt_t            i_read_ckpt,
    input logic                  i_lbuf_en,
    input parcel_t [PACKET_PARCELS-1:0] i_image,
    input pc_t                   i_tracked_pc,
    input logic                  i_tracked_epoch,
    input logic       [     3:0] i_check
);

  typedef logic [PTR_W-1:0] ptr_t;

  // request stream
  logic        [1:0]          req_count;
  pkt_addr_t   [1:0]          req_pkt;
  pkt_attr_t   [1:0]          req_attr;
  parcel_idx_t [1:0]          req_entry;
  logic        [1:0]          req_part;
  logic        [1:0][PTR_W-1:0] req_ptr;
  packet_t     [1:0]          l_data;

  // outputs
  logic        [2:0]          credit;
  logic        [1:0][PTR_W-1:0] read_ptr;
  logic                       oldest_valid;
  ptr_t                       oldest_ptr;
  logic                       fix_valid;
  restart_t                   fix;
  ptr_t                       fix_ptr;
  logic                       btb_inval_valid;
  pkt_addr_t                  btb_inval_pkt;
  logic                       btb_inval_way;
  logic                       raw_valid;
  raw_bundle_t                raw;
  logic                       x_held;
  logic                       x_wait_parked;

  block_pred_t [1:0]          no_pred;
  xid_t        [1:0]          no_id;

  assign no_pred = '0;
  assign no_id   = '0;

  gsi_aligner #(
      .DECOMP_EN(1'b1)
  ) u_dut (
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
      .i_cut_hold       (i_cut_hold),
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
      .i_raw_ready      (i_raw_ready),
      .i_lpred          ('0),
      .i_lbuf_en        (i_lbuf_en),
      .o_x_held         (x_held),
      .o_x_wait_parked  (x_wait_parked),
      .o_head           (),
      .o_occ            (),
      .o_live           (),
      .o_slot_data      (),
      .o_x_free         (),
      .o_x_first        (),
      .o_cut_beats      (),
      .o_cut_start      (),
      .o_cut_len_code   (),
      .o_cut_next       (),
      .o_beat_faulted   (),
      .o_x_refetch      (),
      .i_ecc_retry      (1'b0),
      .i_ecc_fault      (1'b0)
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  logic restart;

  assign restart = i_flush || fix_valid;

  // Memory image: free parcels for the eight parcel positions of a packet, fixed in the reset
  // cycle. Bit 15 (a decode bit that the aligner passes on untouched) is replaced by a tag, set
  // only in the parcel at one tracked address read in one tracked epoch. The epoch changes at every
  // restart, so the tag also tells a parcel read before a restart from one read after it.
  parcel_t [PACKET_PARCELS-1:0] image_r;
  pc_t                          tracked_pc_r;
  logic                         tracked_epoch_r;
  logic                         epoch_r;

  // Without CORRECTIONS, bits 13:6 hold a plain header (no transfer, loop, hint or wait), so
  // predecode raises no correction and the proof reaches deeper.
  function automatic logic [7:0] middle(parcel_t parcel);
    return CORRECTIONS ? parcel[13:6] : 8'h00;
  endfunction

  always_ff @(posedge i_clk) begin
    if (init_r) begin
      image_r         <= i_image;
      tracked_pc_r    <= i_tracked_pc;
      tracked_epoch_r <= i_tracked_epoch;
    end
  end

  // Fetch: a sequential packet stream from a free start after each restart, in two-packet
  // blocks, read within the buffer's credit, with the data one cycle later as from the TCM.
  logic      started_r;
  pkt_addr_t next_pkt_r;
  logic      next_part_r;
  ptr_t      next_ptr_r;
  logic      first_r;
  pkt_addr_t [1:0] flight_pkt_r;
  logic      [1:0] flight_epoch_r;

  always_comb begin
    req_count = i_req_count;
    for (int lane = 0; lane < 2; lane++) begin
      req_pkt[lane]               = (started_r ? next_pkt_r : i_start_pkt) + pkt_addr_t'(lane);
      req_part[lane]              = started_r ? (next_part_r ^ 1'(lane)) : 1'(lane);
      req_ptr[lane]               = next_ptr_r + ptr_t'(started_r ? (next_part_r && (lane == 1)) :
                                                                   1'b0);
      req_entry[lane]             = (!started_r && (lane == 0)) ? i_start_entry : '0;
      req_attr[lane]              = '0;
      req_attr[lane].in_tcm       = 1'b1;
      req_attr[lane].static_mode  = i_static_mode[lane];
    end
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (i_req_count != 2'd3);
    assume ({1'b0, i_req_count} <= credit);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r   <= 1'b0;
      next_ptr_r  <= '0;
      next_part_r <= 1'b0;
      epoch_r     <= 1'b0;
    end else if (restart) begin
      started_r   <= 1'b0;
      next_ptr_r  <= next_ptr_r + 1'b1;
      next_part_r <= 1'b0;
      epoch_r     <= !epoch_r;
    end else if (req_count != 2'd0) begin
      started_r   <= 1'b1;
      next_pkt_r  <= req_pkt[0] + pkt_addr_t'(req_count);
      next_part_r <= req_part[0] ^ (req_count == 2'd1);
      next_ptr_r  <= req_ptr[0] + ptr_t'(req_part[0] || (req_count == 2'd2));
    end
    flight_pkt_r <= req_pkt;
    for (int lane = 0; lane < 2; lane++) flight_epoch_r[lane] <= epoch_r;
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int parcel = 0; parcel < PACKET_PARCELS; parcel++) begin
        l_data[lane][PARCEL_BITS*parcel+:PARCEL_BITS] = {
          ({flight_pkt_r[lane], 3'(parcel)} == tracked_pc_r) &&
              (flight_epoch_r[lane] == tracked_epoch_r),
          image_r[parcel][14],
          middle(image_r[parcel]),
          image_r[parcel][5:0]
        };
      end
    end
  end

  // First address after a restart, and the end of the last bundle handed on. A bundle that
  // raises a correction stays in X and is handed on after it, so it keeps the expectations and the
  // epoch from before the correction.
  logic expect_first_r;
  pc_t  first_pc_r;
  logic expect_next_r;
  pc_t  next_pc_r;
  logic stopped_r;
  logic hand_on;
  logic old_held_r;
  logic old_known_r;
  pc_t  old_pc_r;
  logic old_epoch_r;
  logic check_known;
  pc_t  check_pc;
  logic check_epoch;

  assign hand_on     = raw_valid && i_raw_ready;
  assign check_known = old_held_r ? old_known_r : (expect_first_r || expect_next_r);
  assign check_pc    = old_held_r ? old_pc_r : expect_first_r ? first_pc_r : next_pc_r;
  assign check_epoch = old_held_r ? old_epoch_r : epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      expect_first_r <= 1'b0;
      expect_next_r  <= 1'b0;
    end else begin
      if (!started_r && (req_count != 2'd0)) begin
        expect_first_r <= 1'b1;
        first_pc_r     <= {req_pkt[0], req_entry[0]};
      end
      if (hand_on && !old_held_r) begin
        expect_first_r <= 1'b0;
        expect_next_r  <= 1'b1;
        next_pc_r      <= raw.pc + pc_t'(raw.len);
      end
    end

    if (!i_rst_n || i_flush || hand_on) begin
      old_held_r <= 1'b0;
    end else if (fix_valid && raw_valid) begin
      old_held_r  <= 1'b1;
      old_known_r <= expect_first_r || expect_next_r;
      old_pc_r    <= expect_first_r ? first_pc_r : next_pc_r;
      old_epoch_r <= epoch_r;
    end

    if (!i_rst_n || i_flush) begin
      stopped_r <= 1'b0;
    end else if (hand_on && (raw.fault != FAULT_NONE)) begin
      stopped_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r && hand_on) begin
      // nothing after a faulted bundle, and nothing before the first read of a restart
      assert (!stopped_r);
      assert (check_known);
      // the first bundle starts at the restart's entry, and each one where the last ended
      assert (raw.pc == check_pc);
      // Every parcel comes from its own address, read since the last restart. One parcel, picked
      // freely, is checked in each cycle.
      if ((raw.fault == FAULT_NONE) && (i_check < raw.len) && (i_check < 4'(MAX_PARCELS))) begin
        assert (raw.parcels[i_check][15] ==
                ((raw.pc + pc_t'(i_check) == tracked_pc_r) && (check_epoch == tracked_epoch_r)));
        assert (raw.parcels[i_check][14:0] == {
          image_r[raw.pc[2:0] + i_check[2:0]][14],
          middle(image_r[raw.pc[2:0] + i_check[2:0]]),
          image_r[raw.pc[2:0] + i_check[2:0]][5:0]
        });
      end
    end
  end

endmodule
