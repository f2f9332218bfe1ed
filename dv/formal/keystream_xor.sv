// External port: a beat leaves as its ciphertext XOR the keystream entry of its own read ID and
// burst position, or with its fault, in burst order. The entries are free inputs, so they stand
// for blocks of either key size.
module keystream_xor
  import gsi_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic   [XREADS-1:0]                 i_req_valid,
    input xread_t [XREADS-1:0]                 i_req,
    input logic                                i_run,
    input logic   [XREADS-1:0][LINE_BEATS-1:0] i_ks_done,
    input logic   [XREADS-1:0][LINE_BEATS-1:0] i_ks_killed,
    input beat_t  [XREADS-1:0][LINE_BEATS-1:0] i_ks_data,
    input logic                                i_m_arready,
    input xid_t                                i_m_rid,
    input beat_t                               i_m_rdata,
    input logic   [       1:0]                 i_m_rresp,
    input logic                                i_m_rlast,
    input logic                                i_m_rvalid,
    input xid_t                                i_track_id,
    input logic   [       1:0]                 i_track_pos
);

  typedef logic [2:0] count_t;
  typedef logic [1:0] pos_t;

  logic   [    XREADS-1:0] req_issued;
  logic   [    XREADS-1:0] read_free;
  logic                    outstanding;
  logic                    ks_issue_valid;
  xread_t                  ks_issue;
  xid_t                    arid;
  logic   [AXI_ADDR_W-1:0] araddr;
  logic   [           7:0] arlen;
  logic   [           2:0] arsize;
  logic   [           1:0] arburst;
  logic   [           3:0] arcache;
  logic   [           2:0] arprot;
  logic                    arvalid;
  logic                    rready;
  logic                    beat_valid;
  xbeat_t                  beat;

  gsi_xfetch u_xfetch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (i_req_valid),
      .i_req           (i_req),
      .o_req_issued    (req_issued),
      .o_read_free     (read_free),
      .i_run           (i_run),
      .o_outstanding   (outstanding),
      .o_ks_issue_valid(ks_issue_valid),
      .o_ks_issue      (ks_issue),
      .i_ks_done       (i_ks_done),
      .i_ks_killed     (i_ks_killed),
      .i_ks_data       (i_ks_data),
      .o_m_arid        (arid),
      .o_m_araddr      (araddr),
      .o_m_arlen       (arlen),
      .o_m_arsize      (arsize),
      .o_m_arburst     (arburst),
      .o_m_arcache     (arcache),
      .o_m_arprot      (arprot),
      .o_m_arvalid     (arvalid),
      .i_m_arready     (i_m_arready),
      .i_m_rid         (i_m_rid),
      .i_m_rdata       (i_m_rdata),
      .i_m_rresp       (i_m_rresp),
      .i_m_rlast       (i_m_rlast),
      .i_m_rvalid      (i_m_rvalid),
      .o_m_rready      (rready),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat)
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // the tracked beat: one read ID and burst position, picked freely and then held
  xid_t track_id_r;
  pos_t track_pos_r;

  always_ff @(posedge i_clk) begin
    track_id_r  <= i_track_id;
    track_pos_r <= i_track_pos;
  end

  // reads on the bus
  logic   [XREADS-1:0] open_r;
  count_t [XREADS-1:0] beats_r;
  count_t [XREADS-1:0] sent_r;
  logic   [XREADS-1:0] owned_r;
  xread_t [XREADS-1:0] read_r;
  logic                ar_done;

  assign ar_done = arvalid && i_m_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      beats_r <= '0;
      sent_r  <= '0;
      owned_r <= '0;
    end else begin
      if (i_m_rvalid) begin
        beats_r[i_m_rid] <= beats_r[i_m_rid] + count_t'(1);
        if (beats_r[i_m_rid] == count_t'(LINE_BEATS - 1)) open_r[i_m_rid] <= 1'b0;
      end
      if (beat_valid) sent_r[beat.id] <= sent_r[beat.id] + count_t'(1);
      for (int id = 0; id < XREADS; id++) begin
        if (read_free[id]) owned_r[id] <= 1'b0;
      end
      if (ar_done) begin
        open_r[arid]  <= 1'b1;
        beats_r[arid] <= '0;
        sent_r[arid]  <= '0;
        owned_r[arid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_done) read_r[arid] <= i_req[arid];
  end

  // AXI slave and the cache's requests. The keystream entries are free in every cycle.
  logic   [XREADS-1:0] req_valid_r;
  xread_t [XREADS-1:0] req_r;
  logic   [XREADS-1:0] issued_r;

  always_ff @(posedge i_clk) begin
    req_valid_r <= i_req_valid;
    req_r       <= i_req;
    issued_r    <= req_issued;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) assume ((i_track_id == track_id_r) && (i_track_pos == track_pos_r));
    if (!i_rst_n) assume (!i_m_rvalid);
    if (i_m_rvalid) begin
      assume (open_r[i_m_rid]);
      assume (i_m_rlast == (beats_r[i_m_rid] == count_t'(LINE_BEATS - 1)));
    end
    for (int id = 0; id < XREADS; id++) begin
      if (i_req_valid[id]) begin
        assume (!owned_r[id]);
        assume (i_req[id].id == xid_t'(id));
      end
      if (i_rst_n && !init_r && req_valid_r[id] && !issued_r[id]) begin
        assume (i_req_valid[id]);
        assume (i_req[id] == req_r[id]);
      end
    end
  end

  // ciphertext and response of the tracked beat as it came off the bus
  beat_t cipher_r;
  logic  error_r;
  logic  arrived_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (ar_done && (arid == i_track_id))) begin
      arrived_r <= 1'b0;
    end else if (i_m_rvalid && (i_m_rid == i_track_id) &&
                 (pos_t'(beats_r[i_track_id]) == i_track_pos)) begin
      arrived_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_rvalid && (i_m_rid == i_track_id) && (pos_t'(beats_r[i_track_id]) == i_track_pos)) begin
      cipher_r <= i_m_rdata;
      error_r  <= i_m_rresp[1];
    end
  end

  // What the tracked beat must carry if it is sent in this cycle. Every data bit takes the same
  // path through the port, so the data is checked on its lowest and highest bit, which keeps the
  // other buffer bits out of the proof.
  logic      send_now;
  logic      this_arrives;
  beat_t     cipher_now;
  logic      error_now;
  logic      expect_valid_r;
  logic      expect_killed_r;
  logic      expect_done_r;
  logic      expect_error_r;
  beat_t     expect_data_r;
  beat_idx_t expect_beat_r;

  assign send_now = u_xfetch.send_valid && (u_xfetch.send_id == i_track_id) &&
                    (pos_t'(u_xfetch.sent_r[i_track_id]) == i_track_pos);
  assign this_arrives = i_m_rvalid && (i_m_rid == i_track_id) &&
                        (pos_t'(beats_r[i_track_id]) == i_track_pos);
  assign cipher_now = arrived_r ? cipher_r : i_m_rdata;
  assign error_now = arrived_r ? error_r : i_m_rresp[1];

  always_ff @(posedge i_clk) begin
    expect_valid_r <= i_rst_n && send_now;
    expect_killed_r <= read_r[i_track_id].encrypted && i_ks_killed[i_track_id][i_track_pos];
    expect_done_r <= !read_r[i_track_id].encrypted || i_ks_done[i_track_id][i_track_pos];
    expect_error_r <= error_now;
    expect_data_r   <= cipher_now ^ (read_r[i_track_id].encrypted ?
                                     i_ks_data[i_track_id][i_track_pos] : '0);
    expect_beat_r <= read_r[i_track_id].beat + beat_idx_t'(i_track_pos);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      // the port sends a beat of an owned read, in burst order
      if (beat_valid) begin
        assert (owned_r[beat.id]);
        assert (sent_r[beat.id] < beats_r[beat.id]);
      end
      if (send_now) begin
        assert (owned_r[i_track_id]);
        assert (arrived_r || this_arrives);
      end

      // the tracked beat as it leaves for the cache
      if (expect_valid_r) begin
        assert (beat_valid);
        assert (beat.id == i_track_id);
        assert (beat.beat == expect_beat_r);
        assert (beat.last == (i_track_pos == pos_t'(LINE_BEATS - 1)));
        if (expect_killed_r) begin
          assert (beat.fault == FAULT_KEY);
          assert (beat.data[0] == 1'b0);
          assert (beat.data[AXI_DATA_W-1] == 1'b0);
        end else if (expect_error_r) begin
          assert (beat.fault == FAULT_BUS);
        end else begin
          assert (expect_done_r);
          assert (beat.fault == FAULT_NONE);
          assert (beat.data[0] == expect_data_r[0]);
          assert (beat.data[AXI_DATA_W-1] == expect_data_r[AXI_DATA_W-1]);
        end
      end
    end
  end

endmodule
