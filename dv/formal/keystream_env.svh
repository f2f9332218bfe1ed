// External port and keystream engine with an AXI slave, the cache's requests and labels beside
// the engine's pipeline

  typedef logic [2:0] count_t;
  typedef logic [1:0] pos_t;

  // the tracked beat: one read ID and burst position, picked freely and then held
  xid_t track_id_r;
  pos_t track_pos_r;

  always_ff @(posedge i_clk) begin
    track_id_r  <= i_track_id;
    track_pos_r <= i_track_pos;
  end

  logic [XREADS-1:0]                 req_issued;
  logic [XREADS-1:0]                 read_free;
  logic                              outstanding;
  logic                              ks_issue_valid;
  xread_t                            ks_issue;
  logic [XREADS-1:0][LINE_BEATS-1:0] ks_done;
  logic [XREADS-1:0][LINE_BEATS-1:0] ks_killed;
  beat_t [XREADS-1:0][LINE_BEATS-1:0] ks_data;
  xid_t                              arid;
  logic [AXI_ADDR_W-1:0]             araddr;
  logic [7:0]                        arlen;
  logic [2:0]                        arsize;
  logic [1:0]                        arburst;
  logic [3:0]                        arcache;
  logic [2:0]                        arprot;
  logic                              arvalid;
  logic                              rready;
  logic                              beat_valid;
  xbeat_t                            beat;
  logic [KEY_SLOTS-1:0]              key_started;
  logic [KEY_SLOTS-1:0]              key_loaded;
  logic [KEY_SLOTS-1:0]              key_zeroized;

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
      .i_ks_done       (ks_done),
      .i_ks_killed     (ks_killed),
      .i_ks_data       (ks_data),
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

  gsi_keystream u_keystream (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_key_write_valid(i_key_write_valid),
      .i_key_write      (i_key_write),
      .i_zeroize        (i_zeroize),
      .i_key_size       (i_key_size),
      .o_key_started    (key_started),
      .o_key_loaded     (key_loaded),
      .o_key_zeroized   (key_zeroized),
      .i_issue_valid    (ks_issue_valid),
      .i_issue          (ks_issue),
      .o_entry_done     (ks_done),
      .o_entry_killed   (ks_killed),
      .o_entry_data     (ks_data)
  );

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // Key slots as the interface describes them, k127..k0 or k79..k0. The size is a free input that
  // the register block keeps fixed from a slot's first word or zeroize until reset. A size write is
  // an APB transfer of its own, so the size never changes right after a key write or zeroize.
  logic [KEY_SLOTS-1:0][127:0] key_r;
  logic [KEY_SLOTS-1:0][3:0]   words_r;
  logic [KEY_SLOTS-1:0]        zeroized_r;
  logic [KEY_SLOTS-1:0]        loaded;
  logic [KEY_SLOTS-1:0]        size_r;
  logic [KEY_SLOTS-1:0]        size_fixed_r;
  logic                        short_word;

  // the engine holds an 80-bit key in its top 80 bits
  function automatic key_t engine_key(logic [127:0] key, logic size);
    return size ? key : {key[79:0], 48'd0};
  endfunction

  always_comb begin
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      loaded[slot] = !zeroized_r[slot] && (i_key_size[slot] ?
          (words_r[slot] == 4'b1111) : (words_r[slot][2:0] == 3'b111));
    end
  end

  assign short_word = i_key_size[i_key_write.slot] || (i_key_write.word != 2'd3);

  always_ff @(posedge i_clk) begin
    size_r <= i_key_size;
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      size_fixed_r[slot] <= i_rst_n && ((words_r[slot] != '0) || zeroized_r[slot]
                                        || i_key_write_valid || (i_zeroize != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_r      <= '0;
      words_r    <= '0;
      zeroized_r <= '0;
    end else begin
      if (i_key_write_valid && !loaded[i_key_write.slot] && !zeroized_r[i_key_write.slot]
          && short_word) begin
        case (i_key_write.word)
          2'd0: key_r[i_key_write.slot][31:0] <= i_key_write.data;
          2'd1: key_r[i_key_write.slot][63:32] <= i_key_write.data;
          2'd2: begin
            if (i_key_size[i_key_write.slot]) key_r[i_key_write.slot][95:64] <= i_key_write.data;
            else key_r[i_key_write.slot][79:64] <= i_key_write.data[15:0];
          end
          default: key_r[i_key_write.slot][127:96] <= i_key_write.data;
        endcase
        words_r[i_key_write.slot][i_key_write.word] <= 1'b1;
      end
      for (int slot = 0; slot < KEY_SLOTS; slot++) begin
        if (i_zeroize[slot]) begin
          key_r[slot]      <= '0;
          words_r[slot]    <= '0;
          zeroized_r[slot] <= 1'b1;
        end
      end
    end
  end

  // reads as issued on the bus
  logic   [XREADS-1:0] open_r;
  count_t [XREADS-1:0] beats_r;
  logic   [XREADS-1:0] owned_r;
  xread_t [XREADS-1:0] read_r;
  logic   [XREADS-1:0] dead_r;
  logic                ar_done;
  logic   [XREADS-1:0] dead_now;

  assign ar_done = arvalid && i_m_arready;

  // A read is dead once its slot was empty at its issue or zeroized since. Beats sent from the
  // cycle after that must carry the key fault.
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      dead_now[id] = dead_r[id] || (read_r[id].encrypted && i_zeroize[read_r[id].key_slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      beats_r <= '0;
      owned_r <= '0;
      dead_r  <= '0;
    end else begin
      dead_r <= dead_now;
      if (i_m_rvalid) begin
        beats_r[i_m_rid] <= beats_r[i_m_rid] + count_t'(1);
        if (beats_r[i_m_rid] == count_t'(LINE_BEATS - 1)) open_r[i_m_rid] <= 1'b0;
      end
      for (int id = 0; id < XREADS; id++) begin
        if (read_free[id]) owned_r[id] <= 1'b0;
      end
      if (ar_done) begin
        open_r[arid]  <= 1'b1;
        beats_r[arid] <= '0;
        owned_r[arid] <= 1'b1;
        dead_r[arid]  <= i_req[arid].encrypted && (!loaded[i_req[arid].key_slot] ||
                                                   i_zeroize[i_req[arid].key_slot]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_done) read_r[arid] <= i_req[arid];
  end

  // AXI slave and the cache's requests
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
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      if (!init_r && size_fixed_r[slot]) assume (i_key_size[slot] == size_r[slot]);
    end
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

  // Labels that travel beside the engine's pipeline: read ID, burst position and key size of every
  // block. The block at the input must be the counter of its read under the key of its slot.
  typedef struct packed {
    logic valid;
    xid_t id;
    pos_t pos;
    logic size;
  } label_t;

  label_t                      label_in;
  label_t [GHOST_STAGES-1:0]   label_r;
  label_t                      label_last;
  logic   [63:0]               counter;
  xread_t                      in_read;

  assign in_read        = read_r[u_keystream.in_block.id];
  assign counter        = {in_read.nonce, 3'b000, in_read.line,
                           in_read.beat + beat_idx_t'(u_keystream.in_block.pos)};
  assign label_in.valid = u_keystream.in_block.valid;
  assign label_in.id    = u_keystream.in_block.id;
  assign label_in.pos   = u_keystream.in_block.pos;
  assign label_in.size  = i_key_size[in_read.key_slot];
  assign label_last     = label_r[GHOST_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < GHOST_STAGES; stage++) label_r[stage].valid <= 1'b0;
    end else begin
      label_r[0] <= label_in;
      for (int stage = 1; stage < GHOST_STAGES; stage++) label_r[stage] <= label_r[stage-1];
    end
  end

  // the tracked entry, written since its read issued
  logic entry_new_r;
  logic entry_new;
  logic entry_write;

  assign entry_write = u_keystream.last.valid && (u_keystream.last.id == i_track_id) &&
                       (u_keystream.last.pos == i_track_pos);
  assign entry_new   = entry_write || entry_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (ar_done && (arid == i_track_id))) begin
      entry_new_r <= 1'b0;
    end else begin
      entry_new_r <= entry_new;
    end
  end

  // blocks of the tracked ID still in the engine
  logic in_engine;

  always_comb begin
    in_engine = label_in.valid && (label_in.id == i_track_id);
    for (int stage = 0; stage < GHOST_STAGES; stage++) begin
      if (label_r[stage].valid && (label_r[stage].id == i_track_id)) in_engine = 1'b1;
    end
  end

  // what the tracked beat must carry when it is sent in this cycle
  logic    send_now;
  logic    expect_valid_r;
  logic    expect_dead_r;
  logic    expect_enc_r;
  logic    expect_new_r;
  beat_idx_t expect_beat_r;

  assign send_now = u_xfetch.send_valid && (u_xfetch.send_id == i_track_id) &&
                    (pos_t'(u_xfetch.sent_r[i_track_id]) == i_track_pos);

  always_ff @(posedge i_clk) begin
    expect_valid_r  <= i_rst_n && send_now;
    expect_dead_r   <= dead_r[i_track_id];
    expect_enc_r    <= read_r[i_track_id].encrypted;
    expect_new_r <= entry_new;
    expect_beat_r   <= read_r[i_track_id].beat + beat_idx_t'(i_track_pos);
  end
